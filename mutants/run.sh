#!/usr/bin/env bash
# Apply each mutant of mutants/table.csv to a copy of the tree and run its test there.
# Usage: mutants/run.sh [--top] [id...]   (default: every row). Without --top each row runs its unit
# test (column test), with --top its top-level test (column top). MUTANT_JOBS sets the parallel runs,
# VJOBS the Verilator jobs of each build, and COMPILER_CACHE the ccache folder that the builds share.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${MUTANT_BUILD:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
venv=${VENV:-$work/venv}
vjobs=${VJOBS:-1}
cache=${COMPILER_CACHE:-$work/ccache}
mode=unit
if [ "${1:-}" = "--top" ]; then
  mode=top
  shift
fi
mkdir -p "$work"

run_one() {
  local id=$1 row file line old new test top target copy current indent status sim started copt
  row=$(python3 -c 'import csv, sys
for r in csv.DictReader(open(sys.argv[1])):
    if r["id"] == sys.argv[2]:
        print("\t".join([r["file"], r["line"], r["old"], r["new"], r["test"], r["top"]]))' \
    "$root/mutants/table.csv" "$id")
  IFS=$'\t' read -r file line old new test top <<<"$row"
  if [ "$mode" = top ]; then
    test=top-$top
  fi
  copy="$work/$mode/$id"
  rm -rf "$copy" && mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  target="$copy/rtl/$file"
  current=$(sed -n "${line}p" "$target" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE $test (line $line of $file changed)"
    return
  fi
  indent=$(sed -n "${line}p" "$target" | sed 's/[^ ].*//')
  awk -v n="$line" -v text="$indent$new" 'NR == n {print text; next} {print}' "$target" > "$target.new" \
    && mv "$target.new" "$target"
  # The C++ of a top-level build is not optimised, see MUTANTS in the Makefile
  case $test in
    unit-*) sim="$copy/build/unit/${test#unit-}/sim" copt="" ;;
    top-*) sim="$copy/build/top/sim" copt=-O0 ;;
  esac
  started=$(date +%s)
  timeout 1800 make -C "$copy" BUILD="$copy/build" VENV="$venv" VJOBS="$vjobs" \
    COMPILER_CACHE="$cache" COPT="$copt" "$test" > "$copy/run.log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    # A wall-clock time-out is no kill.
    echo "$id TIMEOUT $test"
  elif [ ! -x "$sim" ]; then
    echo "$id NOBUILD $test"
  elif grep -q "^KNOWN FAIL" "$copy/run.log"; then
    # A test that is a listed known issue fails anyway, so it tells nothing.
    echo "$id KNOWN $test"
  elif [ $status -eq 0 ]; then
    echo "$id SURVIVED $test $(($(date +%s) - started)) s"
  else
    echo "$id KILLED $test $(($(date +%s) - started)) s"
  fi
  # Keep the log and drop the build, which a full run would otherwise fill the disk with
  if [ "${MUTANT_KEEP:-0}" = 0 ]; then
    find "$copy" -mindepth 1 -maxdepth 1 ! -name run.log -exec rm -rf {} +
  fi
}
export -f run_one
export root work venv vjobs cache mode

ids=("$@")
[ ${#ids[@]} -eq 0 ] && mapfile -t ids < <(tail -n +2 "$root/mutants/table.csv" | cut -d, -f1)
[ -x "$venv/bin/python" ] || { echo "no Python environment at $venv, run make first"; exit 1; }
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' | sort -V \
  | tee "$work/results_$mode.txt"

# A survivor must be listed in mutants/waived.csv as proved equivalent or argued by reading, and at
# most two may rest on reading alone.
waived=$(python3 -c 'import csv, sys
for r in csv.DictReader(open(sys.argv[1])):
    print(r["id"])' "$root/mutants/waived.csv")
reading=$(python3 -c 'import csv, sys
print(sum(1 for r in csv.DictReader(open(sys.argv[1])) if r["proof"] == "reading"))' \
  "$root/mutants/waived.csv")
[ "$reading" -le 2 ] || { echo "$reading mutants waived on reading alone, at most two may be"; exit 1; }

# A row whose line is gone or that does not build is a failed check until mutants/draw.py --relocate
# has updated the table.
open=$(grep -E "SURVIVED|TIMEOUT|KNOWN" "$work/results_$mode.txt" | cut -d' ' -f1 \
  | grep -vxF -f <(echo "$waived") || true)
broken=$(grep -E "GONE|NOBUILD" "$work/results_$mode.txt" | cut -d' ' -f1 || true)
echo "$mode: killed $(grep -c KILLED "$work/results_$mode.txt"), waived survivors" \
  "$(grep -E "SURVIVED" "$work/results_$mode.txt" | cut -d' ' -f1 | grep -cxF -f <(echo "$waived"))," \
  "open survivors $(echo "$open" | grep -c .), gone or not built $(echo "$broken" | grep -c .)"
[ -z "$open" ] && [ -z "$broken" ]
