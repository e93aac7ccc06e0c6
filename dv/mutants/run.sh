#!/usr/bin/env bash
# Runs mutants of dv/mutants/mutants.tsv, each in its own copy of the committed repository (HEAD) under
# build/mutants/ID.
#
# A mutant is killed when its test fails by a check, an assertion or the testbench's watchdog. A test
# that passes leaves it survived. A build error and a wall-clock time-out are no kill.
#
# Usage: dv/mutants/run.sh [--table FILE] [--units FILE] [--jobs N] [--timeout S] [all | ID...]
#   --units FILE  run only the rows whose unit is listed in FILE (one unit a line)
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/mutants.tsv
units_file=""
jobs=$(nproc 2>/dev/null || echo 2)
timeout=600
ids=()

while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --units) units_file=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    all) shift ;;
    M*) ids+=("$1"); shift ;;
    *) echo "usage: $0 [--table FILE] [--units FILE] [--jobs N] [--timeout S] [all | ID...]" >&2; exit 2 ;;
  esac
done

if [ ! -f "$table" ]; then
  echo "ERROR: no mutant table $table"
  exit 1
fi
if [ -n "$units_file" ] && [ ! -f "$units_file" ]; then
  echo "ERROR: no unit list $units_file"
  exit 1
fi

out=build/mutants
mkdir -p "$out"

# Rows to run
selected=$out/selected.tsv
awk -F'\t' -v ids="${ids[*]:-}" -v units_file="$units_file" '
  BEGIN {
    n = split(ids, list, " ")
    for (i = 1; i <= n; i++) want[list[i]] = 1
    if (units_file != "") {
      while ((getline line < units_file) > 0) {
        sub(/#.*/, "", line)
        gsub(/[ \t]/, "", line)
        if (line != "") unit[line] = 1
      }
      filter_units = 1
    }
  }
  NR == 1 { next }
  (n == 0 || ($1 in want)) && (!filter_units || ($2 in unit))
' "$table" > "$selected"

if [ ! -s "$selected" ]; then
  echo "ERROR: no mutant selected"
  exit 1
fi

# One mutant: copy, apply, run its test, classify
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$out/$id bench name current indent status result log
  rm -rf "$copy"
  mkdir -p "$copy"
  git archive HEAD | tar -xf - -C "$copy"

  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$(echo "$current" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')" != "$old" ]; then
    echo "line-gone" > "$copy/result"
    return
  fi
  indent=$(echo "$current" | sed 's/[^[:space:]].*//')
  awk -v target="$line" -v text="$indent$new" 'NR == target { print text; next } { print }' \
    "$copy/$file" > "$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"

  bench=${test%%/*}
  name=${test#*/}
  log=$copy/run.log
  (cd "$copy" && python3 dv/scripts/run_tests.py --jobs 1 --timeout "$timeout" --build-dir build/sim \
    --only "^${bench}\$" --filter "^${bench}/${name}\$") > "$log" 2>&1
  status=$?

  result=$(grep -E "^(PASS|FAIL) ${bench}/${name} " "$log" | head -n 1)
  if [ -z "$result" ]; then
    echo "error" > "$copy/result"
  elif [[ "$result" == PASS* ]]; then
    echo "survived" > "$copy/result"
  elif [[ "$result" == *"build failed"* ]] || [[ "$result" == *"C compile"* ]]; then
    echo "build-error" > "$copy/result"
  elif [[ "$result" == *"time-out"* ]] || [[ "$result" == *"build timed out"* ]]; then
    echo "timeout" > "$copy/result"
  elif [ "$status" -ne 0 ]; then
    echo "killed" > "$copy/result"
  else
    echo "error" > "$copy/result"
  fi
}
export -f run_one
export out timeout

# Each row runs in the background, at most jobs at once
running=0
while IFS=$'\t' read -r id unit file line class old new test; do
  run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done < "$selected"
wait

killed=0
other=0
printf '%-4s %-14s %-34s %-8s %-12s %s\n' id unit line class result test
while IFS=$'\t' read -r id unit file line class old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo error)
  printf '%-4s %-14s %-34s %-8s %-12s %s\n' "$id" "$unit" "$file:$line" "$class" "$result" "$test"
  if [ "$result" = killed ]; then
    killed=$((killed + 1))
  else
    other=$((other + 1))
  fi
done < "$selected"
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
