#!/usr/bin/env python3
"""Draw the mutant table: lines picked with shuf, one fault per line from a fixed operator list.

With no argument the first draw is made. --relocate moves each row to the line that now holds its old
text and drops a row whose line is gone, logging it in mutants/removed.csv. --extend adds rows, on lines
not yet in the table, until every RTL file with logic holds at least three rows and one of each class
its lines offer (control, data, reset). --files and --exclude limit --extend to some files. --refill
is kept as a name for --extend over every file.
"""
import argparse
import csv
import difflib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

SEED = "pallet-roc-mutants"
TOTAL = 30
PER_FILE = 3
CLASSES = ("control", "data", "reset")
FIELDS = ["id", "file", "line", "class", "old", "new", "test", "top"]

# Unit file -> the unit test that must catch a fault in it. A file without a unit test of its own
# names the unit test that builds it. In a package the enclosing function picks the test.
UNIT_TESTS = {
    "plt_timebase.sv": "unit-cap",
    "plt_cap.sv": "unit-cap",
    "plt_buf.sv": "unit-buf",
    "plt_buf_walk.sv": "unit-buf",
    "plt_match.sv": "unit-match",
    "plt_match_queue.sv": "unit-match",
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
    "plt_tmr_vote.sv": "unit-ctl",
    "plt_counters.sv": "unit-ctl",
    "plt_fifo.sv": "unit-sort",
    "plt_ram_1p.sv": "unit-buf",
    "plt_sync.sv": "unit-sync",
    "plt_rst_sync.sv": "unit-sync",
    "plt_top.sv": "top-counters_hits",
    "plt_pkg.sv": {"gray_encode": "unit-cap", "gray_decode": "unit-cap", "bin_claimed": "unit-buf"},
}

# Unit file -> the top-level test that exercises the same feature.
TOP_TESTS = {
    "plt_timebase.sv": "gray_wrap",
    "plt_cap.sv": "late_ages",
    "plt_buf.sv": "buffer_full",
    "plt_buf_walk.sv": "extract_timing",
    "plt_match.sv": "overlap",
    "plt_match_queue.sv": "skip_sync",
    "plt_match_fetch.sv": "overlap",
    "plt_match_write.sv": "skip_order",
    "plt_sort.sv": "reverse_columns",
    "plt_frame.sv": "derand_full",
    "plt_rs_enc.sv": "smoke",
    "plt_gf256.sv": "smoke",
    "plt_mask.sv": "mask_leak",
    "plt_mask_bank.sv": "counters_mask",
    "plt_mask_sweep.sv": "mask_leak",
    "plt_census.sv": "census_skew",
    "plt_secded_enc.sv": "counters_mask",
    "plt_secded_dec.sv": "counters_mask",
    "plt_trig.sv": "master_latency",
    "plt_fastor.sv": "fastor_mask",
    "plt_coinc.sv": "master_veto",
    "plt_ctl.sv": "regs",
    "plt_tmr_reg.sv": "counters_tmr",
    "plt_tmr_vote.sv": "counters_tmr",
    "plt_counters.sv": "counters_hits",
    "plt_fifo.sv": "random_traffic",
    "plt_ram_1p.sv": "smoke",
    "plt_sync.sv": "master_latency",
    "plt_rst_sync.sv": "reset_traffic",
    "plt_top.sv": "counters_hits",
    "plt_pkg.sv": {"gray_encode": "gray_wrap", "gray_decode": "gray_wrap", "bin_claimed": "overlap"},
}

# Fixed operator list, tried on a line in a seeded random order. The first draw used the first
# sixteen. The rest give a fault to reset values of '0 and '1, to XOR accumulations and to branch
# conditions without an operator.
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
    (r"(?<![\w'])'0(?![\w'])", "'1"),
    (r"(?<![\w'])'1(?![\w'])", "'0"),
    (r"\^=", "|="),
    (r"\bif \((?!!)", "if (!"),
]
FIRST_DRAW_OPERATORS = 16
FIRST_DRAW_FILES = [
    "plt_timebase.sv", "plt_cap.sv", "plt_buf.sv", "plt_buf_walk.sv", "plt_match.sv", "plt_match_fetch.sv",
    "plt_match_write.sv", "plt_sort.sv", "plt_frame.sv", "plt_rs_enc.sv", "plt_gf256.sv", "plt_mask.sv",
    "plt_mask_bank.sv", "plt_mask_sweep.sv", "plt_census.sv", "plt_secded_enc.sv", "plt_secded_dec.sv",
    "plt_trig.sv", "plt_fastor.sv", "plt_coinc.sv", "plt_ctl.sv", "plt_tmr_reg.sv", "plt_counters.sv"
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|full|empty|busy|tick|sync|eos|last|done)\b|_valid|_ready|state_")
SKIP = re.compile(r"^\s*(//|`|assert|cover|\$|localparam|parameter|typedef|import|module|input|output|logic\s*\[?.*;\s*$)")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*rst_ni\s*\)")
FUNCTION = re.compile(r"\bfunction\b.*?(\w+)\s*\(")


def candidates(path, operators=len(OPERATORS)):
    """Lines of path that an operator can change, as (file, line, class, function)."""
    ops = OPERATORS[:operators]
    package = path.name.endswith("_pkg.sv")
    rows = []
    depth = 0
    shadow = False
    reset_level = 0
    function = None
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        stripped = code.strip()

        # Checks that synthesis never sees, and macros that simulation never compiles
        if stripped.startswith("`ifndef SYNTHESIS"):
            shadow = "`endif"
        elif stripped.startswith("`ifdef SYNTHESIS") and operators > FIRST_DRAW_OPERATORS:
            shadow = "`else"
        if shadow:
            if stripped.startswith("`endif") or stripped.startswith(shadow):
                shadow = False
            continue
        if depth > 0 or stripped.startswith("`PLT_"):
            depth += code.count("(") - code.count(")")
            continue

        # Reset branches of the flops
        in_reset = False
        if reset_level > 0:
            reset_level -= len(re.findall(r"\bend\b", code))
            if reset_level > 0:
                in_reset = True
                reset_level += len(re.findall(r"\bbegin\b", code))
        reset_condition = "rst_ni" in code and not SKIP.match(code)
        if RESET_IF.search(code) and re.search(r"\bbegin\b", code):
            reset_level = 1

        header = FUNCTION.search(stripped)
        if header:
            function = header.group(1)
        if stripped.startswith("endfunction"):
            function = None
        if not stripped or SKIP.match(code) or "function" in stripped:
            continue
        if stripped.startswith("for ("):
            continue
        if package and function is None:
            continue
        if any(re.search(old, code) for old, _ in ops):
            if operators == FIRST_DRAW_OPERATORS:
                kind = "control" if CONTROL.search(code) else "data"
            elif in_reset or reset_condition:
                kind = "reset"
            else:
                kind = "control" if CONTROL.search(code) else "data"
            rows.append((path.name, number, kind, function))
    return rows


def lookup(table, row):
    entry = table[row[0]]
    return entry[row[3]] if isinstance(entry, dict) else entry


def mutate(text, rng, kind):
    code = text.split("//")[0]
    options = [op for op in OPERATORS if re.search(op[0], code)]
    if kind == "reset":
        # A reset row changes the reset value or the reset condition, never the else branch
        options = [op for op in options if op[0] != r"\bif \((?!!)"] or options
    rng.shuffle(options)
    old, new = options[0]
    match = re.search(old, code)
    return text[:match.start()] + new + text[match.end():]


def shuffle_lines(entries, count, seed):
    with tempfile.TemporaryDirectory() as folder:
        listing = Path(folder) / "pool.txt"
        listing.write_text("".join(f"{f}:{n}\n" for f, n in entries))
        seed_file = Path(folder) / "seed.bin"
        seed_file.write_bytes((seed * 4000).encode())
        picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}", str(listing)],
                                capture_output=True, text=True, check=True).stdout.split()
    return [(name, int(number)) for name, number in (entry.split(":") for entry in picked)]


def draw(root, count_per_kind, seed, taken):
    """The first draw, over the unit files of its time and the first sixteen operators."""
    pool = {"control": [], "data": []}
    for name in FIRST_DRAW_FILES:
        path = root / "rtl" / name
        if not path.exists():
            sys.exit(f"missing unit file {name}")
        for row in candidates(path, FIRST_DRAW_OPERATORS):
            if (row[0], row[1]) not in taken:
                pool[row[2]].append(row)
    rng = random.Random(seed)
    chosen = []
    for kind in ("control", "data"):
        if count_per_kind[kind] == 0:
            continue
        picked = shuffle_lines([(f, n) for f, n, _, _ in pool[kind]], count_per_kind[kind], seed)
        for name, number in picked:
            text = (root / "rtl" / name).read_text().splitlines()[number - 1]
            code = text.split("//")[0]
            options = [op for op in OPERATORS[:FIRST_DRAW_OPERATORS] if re.search(op[0], code)]
            rng.shuffle(options)
            old, new = options[0]
            match = re.search(old, code)
            mutated = text[:match.start()] + new + text[match.end():]
            chosen.append([name, number, kind, text.strip(), mutated.strip(), UNIT_TESTS[name],
                           TOP_TESTS[name]])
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
        path = root / "rtl" / row["file"]
        after = path.read_text().splitlines() if path.exists() else []
        index = int(row["line"]) - 1
        moved = None
        matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
        for tag, i1, i2, j1, _ in matcher.get_opcodes():
            if tag == "equal" and i1 <= index < i2:
                moved = j1 + index - i1
        if moved is None or after[moved].strip() != row["old"]:
            removed.append({"id": row["id"], "reason": f"line {row['line']} of {row['file']} is gone",
                            "file": "", "old": ""})
            print(f"{row['id']} removed, its line is gone")
            continue
        row["line"] = str(moved + 1)
        kept.append(row)
    write_rows(table, kept, list(rows[0].keys()))
    if removed:
        write_rows(removed_path, removed, ["id", "reason", "file", "old"])


def logic_files(root):
    """RTL files with at least one line an operator can change."""
    return sorted(path.name for path in (root / "rtl").glob("*.sv") if candidates(path))


def extend(root, table, files):
    rows = read_rows(table)
    for row in rows:
        row.setdefault("top", "")
        if not row["top"]:
            row["top"] = TOP_TESTS[row["file"]]
    removed_path = root / "mutants" / "removed.csv"
    removed = read_rows(removed_path) if removed_path.exists() else []
    next_id = max(int(row["id"][1:]) for row in rows + removed) + 1
    taken = {(row["file"], int(row["line"])) for row in rows}

    # A line whose fault did not build is not drawn again
    for row in removed:
        if row.get("old"):
            lines = (root / "rtl" / row["file"]).read_text().splitlines()
            taken |= {(row["file"], number) for number, text in enumerate(lines, start=1)
                      if text.strip() == row["old"]}

    def add(name, kind, count):
        nonlocal next_id
        pool = [row for row in candidates(root / "rtl" / name)
                if row[2] == kind and (row[0], row[1]) not in taken]
        seed = f"{SEED}-{name}-{kind}-M{next_id:02d}"
        by_line = {row[1]: row for row in pool}
        lines = (root / "rtl" / name).read_text().splitlines()
        rng = random.Random(seed)
        for _, number in shuffle_lines([(name, number) for number in by_line], count, seed):
            row = by_line[number]
            text = lines[number - 1]
            rows.append({
                "id": f"M{next_id:02d}", "file": name, "line": str(number), "class": kind,
                "old": text.strip(), "new": mutate(text, rng, kind).strip(),
                "test": lookup(UNIT_TESTS, row), "top": lookup(TOP_TESTS, row)
            })
            taken.add((name, number))
            print(f"M{next_id:02d} {kind} on {name}:{number}")
            next_id += 1

    def spare(name):
        counts = {kind: 0 for kind in CLASSES}
        for row in candidates(root / "rtl" / name):
            if (row[0], row[1]) not in taken:
                counts[row[2]] += 1
        return counts

    def have(name):
        return {kind: sum(1 for row in rows if row["file"] == name and row["class"] == kind)
                for kind in CLASSES}

    for name in files:
        if name not in UNIT_TESTS or name not in TOP_TESTS:
            sys.exit(f"{name} has no unit or top-level test in draw.py")
        held = have(name)
        free = spare(name)

        # Every class the file offers first, then control and data in turn up to three rows
        wanted = [kind for kind in CLASSES if held[kind] == 0 and free[kind]]
        for kind in wanted:
            free[kind] -= 1
            held[kind] += 1
        while sum(held.values()) < PER_FILE and any(free.values()):
            order = sorted(("control", "data"), key=lambda kind: held[kind]) + ["reset"]
            kind = next(kind for kind in order if free[kind] > 0)
            wanted.append(kind)
            free[kind] -= 1
            held[kind] += 1
        if sum(held.values()) < PER_FILE:
            print(f"{name}: only {sum(held.values())} rows, no further line an operator can change")
        for kind in CLASSES:
            if wanted.count(kind):
                add(name, kind, wanted.count(kind))

    # Half of the control and data rows in control logic, added where control rows are fewest
    while sum(row["class"] == "control" for row in rows) < sum(row["class"] == "data" for row in rows):
        open_files = [name for name in files if spare(name)["control"] > 0]
        if not open_files:
            print("no control line left to balance the data rows")
            break
        add(min(open_files, key=lambda name: (have(name)["control"], name)), "control", 1)

    write_rows(table, rows, FIELDS)
    counts = {kind: sum(1 for row in rows if row["class"] == kind) for kind in CLASSES}
    print(f"{len(rows)} rows: " + ", ".join(f"{counts[kind]} {kind}" for kind in CLASSES))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--relocate", action="store_true")
    parser.add_argument("--extend", action="store_true")
    parser.add_argument("--refill", action="store_true")
    parser.add_argument("--files", help="comma-separated RTL file names for --extend")
    parser.add_argument("--exclude", help="comma-separated RTL file names that --extend leaves out")
    args = parser.parse_args()

    root = Path(__file__).resolve().parent.parent
    table = root / "mutants" / "table.csv"
    if args.relocate:
        relocate(root, table)
        return
    if args.extend or args.refill:
        files = args.files.split(",") if args.files else logic_files(root)
        excluded = set(args.exclude.split(",")) if args.exclude else set()
        for name in files:
            if not (root / "rtl" / name).exists():
                sys.exit(f"no file rtl/{name}")
        extend(root, table, [name for name in files if name not in excluded])
        return
    if table.exists():
        sys.exit("mutants/table.csv exists; the draw is done once, later draws only add rows")
    chosen = draw(root, {"control": TOTAL // 2, "data": TOTAL // 2}, SEED, set())
    with table.open("w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(FIELDS)
        for index, row in enumerate(chosen, start=1):
            writer.writerow([f"M{index:02d}"] + row)
    print(f"wrote {len(chosen)} rows to {table}")


if __name__ == "__main__":
    main()
