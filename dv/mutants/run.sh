#!/usr/bin/env bash
# Runs mutants of dv/mutants/mutants.tsv, each in its own copy of the committed repository (HEAD) under
# build/mutants/ID.
#
# A mutant is killed when its test fails by a check, an assertion or the testbench's watchdog. A test
# that passes leaves it survived. A build error and a wall-clock time-out are no kill. Unit tests run
# through dv/scripts/run_tests.py; top-level tests run in the team simulator from TEAM_SIM_RUN and
# TEAM_SIM_DPI (set by make), because the top level takes too long to build for each mutant otherwise.
#
# Usage: dv/mutants/run.sh [--table FILE] [--units FILE] [--jobs N] [--timeout S] [all | ID...]
#   --units FILE  run only the rows whose unit is listed in FILE (one unit a line); in a run of all rows
#                 a row of a unit not listed counts as failed
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/mutants.tsv
units_file=""
TEAM_SIM_RUN=${TEAM_SIM_RUN:-}
TEAM_SIM_DPI=${TEAM_SIM_DPI:-}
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
selected=$(mktemp)
trap 'rm -f "$selected"' EXIT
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

# Every row of a full run runs: a row of a unit left out of the list counts as failed
unlisted=$(mktemp)
trap 'rm -f "$selected" "$unlisted"' EXIT
if [ ${#ids[@]} -eq 0 ]; then
  awk 'NR > 1' "$table" | grep -v -x -F -f "$selected" > "$unlisted" || true
fi

if [ ! -s "$selected" ]; then
  echo "ERROR: no mutant selected"
  exit 1
fi

# Top-level test in the team simulator, in the current folder; prints one runner-style result line
run_top() {
  local name=$1 work=build/team line plusargs defines flags source object objects=() vltstd command status
  mkdir -p "$work"
  line=$(sed 's/#.*//' dv/tb/tests.txt | awk -v name="$name" '$1 == name')
  if [ -z "$line" ]; then
    echo "FAIL top/$name (no such test)"
    return
  fi
  plusargs=$(echo "$line" | cut -d' ' -f2-)
  defines=$(grep -h '^+define+' rtl/build_4x4.f | tr '\n' ' ')
  vltstd=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
  flags=(-O2 -std=gnu11 -fPIC "-I$vltstd" -Idv/cmodel)
  for define in $defines; do
    flags+=("-D${define#+define+}")
  done
  for source in $(sed 's#//.*##' dv/tb/csrc.f); do
    object=$work/$(basename "$source" .c).o
    cc "${flags[@]}" -c "$source" -o "$object" || { echo "FAIL top/$name (build failed: C model)"; return; }
    objects+=("$object")
  done
  cc -shared -o "$work/libdpi.so" "${objects[@]}" || { echo "FAIL top/$name (build failed: DPI library)"; return; }

  command=${TEAM_SIM_RUN//\{top\}/tb_dh_mimo_top}
  command=${command//\{seed\}/1}
  command=${command//\{cache\}/$work/cache}
  command=${command//\{defines\}/$defines +incdir+rtl}
  command=${command//\{files\}/dv/tb/files.f}
  command=${command//\{dpi\}/${TEAM_SIM_DPI//\{lib\}/$work/libdpi}}
  command=${command//\{plusargs\}/$plusargs}
  timeout "$timeout" $command > "$work/$name.log" 2>&1 </dev/null
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "FAIL top/$name (time-out after $timeout s)"
  elif ! grep -q '^test ' "$work/$name.log"; then
    echo "FAIL top/$name (build failed, see $work/$name.log)"
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$work/$name.log" &&
    ! grep -E -q -i '%Error|Error:|\bERROR\b' "$work/$name.log"; then
    echo "PASS top/$name"
  else
    echo "FAIL top/$name (exit status $status, see $work/$name.log)"
    false
  fi
}
export -f run_top

# A line's text with runs of blanks squeezed to one space and trimmed
squeeze() {
  echo "$1" | sed -e 's/[[:space:]][[:space:]]*/ /g' -e 's/^ //' -e 's/ $//'
}
export -f squeeze

# One mutant: copy, apply, run its test, classify
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy=$out/$id bench name current indent status result log
  rm -rf "$copy"
  mkdir -p "$copy"
  git archive HEAD | tar -xf - -C "$copy"

  current=$(sed -n "${line}p" "$copy/$file")
  if [ "$(squeeze "$current")" != "$(squeeze "$old")" ]; then
    # The line may have moved with later edits: follow its text, compared with runs of blanks squeezed
    # because reformatting realigns them, when it occurs exactly once
    local matches count
    matches=$(MUTANT_TEXT="$(squeeze "$old")" awk '{ t = $0; gsub(/[ \t]+/, " ", t); sub(/^ /, "", t)
      sub(/ $/, "", t); if (t == ENVIRON["MUTANT_TEXT"]) print NR }' "$copy/$file")
    count=$(echo "$matches" | grep -c .)
    if [ "$count" = 0 ]; then
      echo "line-gone" > "$copy/result"
      return
    elif [ "$count" != 1 ]; then
      echo "line-ambiguous" > "$copy/result"
      return
    fi
    line=$matches
    current=$(sed -n "${line}p" "$copy/$file")
  fi
  echo "$line" > "$copy/line"
  indent=$(echo "$current" | sed 's/[^[:space:]].*//')
  MUTANT_TEXT="$indent$new" awk -v target="$line" 'NR == target { print ENVIRON["MUTANT_TEXT"]; next } { print }' \
    "$copy/$file" > "$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"

  bench=${test%%/*}
  name=${test#*/}
  log=$copy/run.log
  if [ "$bench" = top ]; then
    (cd "$copy" && run_top "$name") > "$log" 2>&1
  else
    (cd "$copy" && python3 dv/scripts/run_tests.py --jobs 1 --timeout "$timeout" --build-dir build/sim \
      --only "^${bench}\$" --filter "^${bench}/${name}\$") > "$log" 2>&1
  fi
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

  # A survivor with an equivalence proof (dv/mutants/equivalence/ID.eqy) is checked against the unchanged
  # RTL, which the proof reads from reference/
  if [ "$(cat "$copy/result")" = survived ] && [ -f "dv/mutants/equivalence/$id.eqy" ]; then
    mkdir -p "$copy/reference"
    git archive HEAD rtl | tar -xf - -C "$copy/reference"
    if (cd "$copy" && TMPDIR=/tmp timeout "$timeout" eqy -f "$root/dv/mutants/equivalence/$id.eqy" -d equivalence) \
      > "$copy/equivalence.log" 2>&1 </dev/null; then
      echo "proved" > "$copy/equivalence"
    else
      echo "not proved" > "$copy/equivalence"
    fi
  fi
}
export -f run_one
export out timeout root TEAM_SIM_RUN TEAM_SIM_DPI

if grep -q $'\ttop/' "$selected" && [ -z "${TEAM_SIM_RUN:-}" ]; then
  echo "ERROR: top-level rows need the team simulator's command (TEAM_SIM_RUN, set by make)"
  exit 1
fi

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

# A waived survivor (dv/mutants/waivers.tsv: id, reason) whose equivalence proof passed counts neither way;
# any other outcome of a waived row still counts
killed=0
other=0
waived=0
printf '%-4s %-14s %-34s %-8s %-12s %s\n' id unit line class result test
while IFS=$'\t' read -r id unit file line class old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo error)
  [ ! -f "$out/$id/line" ] || line=$(cat "$out/$id/line")
  if [ "$result" = survived ] && [ -f dv/mutants/waivers.tsv ] && cut -f1 dv/mutants/waivers.tsv | grep -qx "$id"; then
    if [ "$(cat "$out/$id/equivalence" 2>/dev/null)" = proved ]; then
      result=waived
    else
      result=survived-unproved
    fi
  fi
  printf '%-4s %-14s %-34s %-8s %-12s %s\n' "$id" "$unit" "$file:$line" "$class" "$result" "$test"
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done < "$selected"
while IFS=$'\t' read -r id unit file line class old new test; do
  printf '%-4s %-14s %-34s %-8s %-12s %s\n' "$id" "$unit" "$file:$line" "$class" unit-not-listed "$test"
  other=$((other + 1))
done < "$unlisted"
echo "$waived waived survivors (reasons in dv/mutants/waivers.tsv)"
echo "$killed passed, $other failed"
[ "$other" -eq 0 ] && [ "$killed" -gt 0 ]
