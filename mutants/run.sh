#!/usr/bin/env bash
# Apply each mutant of mutants/table.csv to a copy of the tree and run its test there.
# Usage: mutants/run.sh [id...]   (default: every row). MUTANT_JOBS sets the parallel runs.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${MUTANT_BUILD:-$root/build/mutants}
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"

run_one() {
  local id=$1 row file line old new test copy target current indent status
  row=$(python3 -c 'import csv, sys
for r in csv.DictReader(open(sys.argv[1])):
    if r["id"] == sys.argv[2]:
        print("\t".join([r["file"], r["line"], r["old"], r["new"], r["test"]]))' "$root/mutants/table.csv" "$id")
  IFS=$'\t' read -r file line old new test <<<"$row"
  copy="$work/$id"
  rm -rf "$copy" && mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  target="$copy/rtl/$file"
  current=$(sed -n "${line}p" "$target" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE (line $line of $file changed)"
    return
  fi
  indent=$(sed -n "${line}p" "$target" | sed 's/[^ ].*//')
  awk -v n="$line" -v text="$indent$new" 'NR == n {print text; next} {print}' "$target" > "$target.new" \
    && mv "$target.new" "$target"
  timeout 900 make -C "$copy" BUILD="$copy/build" VENV="$root/build/venv" "$test" > "$copy/run.log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    # A wall-clock time-out is no kill.
    echo "$id TIMEOUT $test"
  elif [ $status -eq 0 ]; then
    echo "$id SURVIVED $test"
  elif [ -x "$copy/build/unit/${test#unit-}/sim" ]; then
    echo "$id KILLED $test"
  else
    echo "$id NOBUILD $test"
  fi
}
export -f run_one
export root work

ids=("$@")
[ ${#ids[@]} -eq 0 ] && mapfile -t ids < <(tail -n +2 "$root/mutants/table.csv" | cut -d, -f1)
make -C "$root" --no-print-directory "$root/build/venv/bin/python" VENV="$root/build/venv" > /dev/null
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort | tee "$work/results.txt"

# Survivors must be waived with a reason in mutants/waived.csv, two at most.
waived=$(tail -n +2 "$root/mutants/waived.csv" 2>/dev/null | cut -d, -f1)
[ "$(echo "$waived" | grep -c .)" -le 2 ] || { echo "more than two waived mutants"; exit 1; }
# A row whose line is gone or that does not build is a failed check until mutants/draw.py --relocate
# has updated the table.
open=$(grep -E "SURVIVED|TIMEOUT" "$work/results.txt" | cut -d' ' -f1 | grep -vxF -f <(echo "$waived") || true)
broken=$(grep -E "GONE|NOBUILD" "$work/results.txt" | cut -d' ' -f1 || true)
echo "killed: $(grep -c KILLED "$work/results.txt"), unwaived survivors: $(echo "$open" | grep -c .)," \
  "gone or not built: $(echo "$broken" | grep -c .)"
[ -z "$open" ] && [ -z "$broken" ]
