#!/usr/bin/env python3
"""Draw the mutant table: lines picked with shuf, one fault per line from a fixed operator list.

With no argument the first draw is made. --relocate moves each row to the line that now holds its old
text and drops a row whose line is gone, logging it in mutants/removed.csv. --refill then draws new rows,
on lines not yet in the table, until the table holds 30 again.
"""
import csv
import difflib
import random
import re
import subprocess
import sys
from pathlib import Path

SEED = "pallet-roc-mutants"
TOTAL = 30

# Unit file -> the test that must catch a fault in it.
UNIT_TESTS = {
    "plt_timebase.sv": "unit-cap",
    "plt_cap.sv": "unit-cap",
    "plt_buf.sv": "unit-buf",
    "plt_buf_walk.sv": "unit-buf",
    "plt_match.sv": "unit-match",
    "plt_match_fetch.sv": "unit-match",
    "plt_match_write.sv": "unit-match",
    "plt_sort.sv": "unit-sort",
    "plt_frame.sv": "unit-frame",
    "plt_rs_enc.sv": "unit-frame",
    "plt_gf256.sv": "unit-gf256",
    "plt_mask.sv": "unit-mask",
    "plt_mask_bank.sv": "unit-mask",
    "plt_mask_sweep.sv": "unit-mask",
    "plt_census.sv": "unit-mask",
    "plt_secded_enc.sv": "unit-secded",
    "plt_secded_dec.sv": "unit-secded",
    "plt_trig.sv": "unit-trig",
    "plt_fastor.sv": "unit-trig",
    "plt_coinc.sv": "unit-trig",
    "plt_ctl.sv": "unit-ctl",
    "plt_tmr_reg.sv": "unit-ctl",
    "plt_counters.sv": "unit-ctl",
}

# Fixed operator list, tried on a line in a seeded random order.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|full|empty|busy|tick|sync|eos|last|done)\b|_valid|_ready|state_")
SKIP = re.compile(r"^\s*(//|`|assert|cover|\$|localparam|parameter|typedef|import|module|input|output|logic\s*\[?.*;\s*$)")


def candidates(path):
    rows = []
    depth = 0
    shadow = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            shadow = True
        if shadow:
            shadow = not stripped.startswith("`endif")
            continue
        if depth > 0 or stripped.startswith("`PLT_"):
            depth += code.count("(") - code.count(")")
            continue
        if not stripped or SKIP.match(code) or "function" in stripped:
            continue
        if stripped.startswith("for ("):
            continue
        if any(re.search(old, code) for old, _ in OPERATORS):
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((path.name, number, kind))
    return rows


def draw(root, count_per_kind, seed, taken):
    pool = {"control": [], "data": []}
    for name in UNIT_TESTS:
        path = root / "rtl" / name
        if not path.exists():
            sys.exit(f"missing unit file {name}")
        for row in candidates(path):
            if (row[0], row[1]) not in taken:
                pool[row[2]].append(row)
    rng = random.Random(seed)
    chosen = []
    for kind in ("control", "data"):
        if count_per_kind[kind] == 0:
            continue
        listing = root / "build" / f"mutant_pool_{kind}.txt"
        listing.parent.mkdir(parents=True, exist_ok=True)
        listing.write_text("".join(f"{f}:{n}\n" for f, n, _ in pool[kind]))
        seed_file = root / "build" / "mutant_seed.bin"
        seed_file.write_bytes((seed * 4000).encode())
        picked = subprocess.run(["shuf", "-n", str(count_per_kind[kind]), f"--random-source={seed_file}",
                                 str(listing)], capture_output=True, text=True, check=True).stdout.split()
        for entry in picked:
            name, number = entry.split(":")
            text = (root / "rtl" / name).read_text().splitlines()[int(number) - 1]
            code = text.split("//")[0]
            options = [op for op in OPERATORS if re.search(op[0], code)]
            rng.shuffle(options)
            old, new = options[0]
            match = re.search(old, code)
            mutated = text[:match.start()] + new + text[match.end():]
            chosen.append([name, number, kind, text.strip(), mutated.strip(), UNIT_TESTS[name]])
    return chosen


def read_rows(path):
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle))


def write_rows(path, rows, fields):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def relocate(root, table):
    # Line numbers in the table are those of the commit that last wrote it. Each row follows its line
    # through the diff from that commit to the working tree, so a repeated text is never confused with
    # another copy of it.
    base = subprocess.run(["git", "log", "-1", "--format=%H", "--", "mutants/table.csv"], cwd=root,
                          capture_output=True, text=True, check=True).stdout.strip()
    rows = read_rows(table)
    kept = []
    removed_path = root / "mutants" / "removed.csv"
    removed = read_rows(removed_path) if removed_path.exists() else []
    for row in rows:
        before = subprocess.run(["git", "show", f"{base}:rtl/{row['file']}"], cwd=root,
                                capture_output=True, text=True, check=True).stdout.splitlines()
        after = (root / "rtl" / row["file"]).read_text().splitlines()
        index = int(row["line"]) - 1
        moved = None
        matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
        for tag, i1, i2, j1, _ in matcher.get_opcodes():
            if tag == "equal" and i1 <= index < i2:
                moved = j1 + index - i1
        if moved is None or after[moved].strip() != row["old"]:
            removed.append({"id": row["id"], "reason": f"line {row['line']} of {row['file']} is gone"})
            print(f"{row['id']} removed, its line is gone")
            continue
        row["line"] = str(moved + 1)
        kept.append(row)
    write_rows(table, kept, list(rows[0].keys()))
    if removed:
        write_rows(removed_path, removed, ["id", "reason"])


def refill(root, table):
    rows = read_rows(table)
    removed_path = root / "mutants" / "removed.csv"
    removed = read_rows(removed_path) if removed_path.exists() else []
    missing = {"control": TOTAL // 2, "data": TOTAL // 2}
    for row in rows:
        missing[row["class"]] -= 1
    missing = {kind: max(count, 0) for kind, count in missing.items()}
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = max(int(row["id"][1:]) for row in rows + removed) + 1
    for values in draw(root, missing, f"{SEED}-M{next_id:02d}", taken):
        rows.append(dict(zip(["id", "file", "line", "class", "old", "new", "test"],
                             [f"M{next_id:02d}"] + [str(v) for v in values])))
        print(f"M{next_id:02d} added on {values[0]}:{values[1]}")
        next_id += 1
    write_rows(table, rows, ["id", "file", "line", "class", "old", "new", "test"])


def main():
    root = Path(__file__).resolve().parent.parent
    table = root / "mutants" / "table.csv"
    if "--relocate" in sys.argv:
        relocate(root, table)
        return
    if "--refill" in sys.argv:
        refill(root, table)
        return
    if table.exists():
        sys.exit("mutants/table.csv exists; the draw is done once, later draws only add rows")
    chosen = draw(root, {"control": TOTAL // 2, "data": TOTAL // 2}, SEED, set())
    with table.open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "file", "line", "class", "old", "new", "test"])
        for index, row in enumerate(chosen, start=1):
            writer.writerow([f"M{index:02d}"] + row)
    print(f"wrote {len(chosen)} rows to {table}")


if __name__ == "__main__":
    main()
