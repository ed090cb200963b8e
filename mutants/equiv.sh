#!/usr/bin/env bash
# Prove mutants equivalent to the design: each row with a task formal/mutants/<id>.sby, or a Yosys
# script formal/mutants/<id>.ys, runs there against a copy of its file with the row applied and the
# module renamed <module>_mutant. The task names its harness, which rows of one module may share. sby and the script exit
# nonzero on a failed or undecided proof.
# Usage: mutants/equiv.sh [id...]   (default: every row with a task)
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${MUTANT_BUILD:-$root/build/mutants}/equiv
mkdir -p "$work"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(ls "$root"/formal/mutants/*.sby "$root"/formal/mutants/*.ys | xargs -n1 basename \
    | sed 's/\.[a-z]*$//' | tr '[:lower:]' '[:upper:]')
fi

status=0
for id in "${ids[@]}"; do
  name=$(echo "$id" | tr '[:upper:]' '[:lower:]')
  row=$(python3 -c 'import csv, sys
for r in csv.DictReader(open(sys.argv[1])):
    if r["id"] == sys.argv[2]:
        print("\t".join([r["file"], r["line"], r["old"], r["new"]]))' "$root/mutants/table.csv" "$id")
  IFS=$'\t' read -r file line old new <<<"$row"
  module=${file%.sv}
  copy="$work/$id"
  rm -rf "$copy" && mkdir -p "$copy"
  cp "$root"/rtl/*.sv "$root"/rtl/*.svh "$copy"
  cp "$root/formal/mutants/${name}".* "$root"/formal/mutants/*_miter.sv "$copy"
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE (line $line of $file changed)"
    status=1
    continue
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^ ].*//')
  awk -v n="$line" -v text="$indent$new" -v module="$module" \
    'NR == n {print text; next} $1 == "module" && $2 == module {sub(module, module "_mutant")} {print}' \
    "$copy/$file" > "$copy/${module}_mutant.sv"
  if [ -f "$copy/${name}.ys" ]; then
    if (cd "$copy" && yosys -q -l yosys.log -s "${name}.ys" > /dev/null 2>&1); then
      echo "$id PROVED equivalent ($(grep -o 'Found [0-9]* \$equiv cells.*' "$copy/yosys.log" | tail -1))"
    else
      echo "$id NOT PROVED (see $copy/yosys.log)"
      grep -E 'unproven|ERROR' "$copy/yosys.log" | tail -3
      status=1
    fi
  elif (cd "$copy" && sby -f -d run "${name}.sby" > sby.log 2>&1); then
    echo "$id PROVED equivalent ($(grep -o 'summary: Elapsed clock time.*' "$copy/sby.log" | head -1))"
  else
    echo "$id NOT PROVED (see $copy/sby.log)"
    tail -3 "$copy/sby.log"
    status=1
  fi
done
exit $status
