#!/usr/bin/env bash
# Runs mutants of dv/mutants/mutants.tsv, each in its own copy of the committed repository (HEAD) under
# build/mutants/ID.
#
# A mutant is killed when its test fails by a check, an assertion or the testbench's watchdog. A test
# that passes leaves it survived. A build error and a wall-clock time-out are no kill. Unit tests run
# through dv/scripts/run_tests.py; top-level tests, and the tests of the unit benches named by
# --team-benches, run in the team simulator from TEAM_SIM_RUN, TEAM_SIM_UNIT_RUN and TEAM_SIM_DPI (set by
# make), because those benches take Verilator far longer to build for each mutant. Each test that the
# team simulator runs for a row is first run once on the unchanged RTL, and a row counts as killed there
# only if that control run passed.
#
# Usage: dv/mutants/run.sh [--table FILE] [--units FILE] [--team-benches LIST] [--jobs N] [--timeout S]
#                          [all | ID...]
#   --units FILE  run only the rows whose unit is listed in FILE (one unit a line); in a run of all rows
#                 a row of a unit not listed counts as failed
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/mutants.tsv
units_file=""
TEAM_SIM_RUN=${TEAM_SIM_RUN:-}
TEAM_SIM_UNIT_RUN=${TEAM_SIM_UNIT_RUN:-}
TEAM_SIM_DPI=${TEAM_SIM_DPI:-}
TEAM_EQUIV_RUN=${TEAM_EQUIV_RUN:-}
team_benches=""
jobs=$(nproc 2>/dev/null || echo 2)
timeout=600
ids=()

while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --units) units_file=$2; shift 2 ;;
    --team-benches) team_benches=$(echo "$2" | tr ',' ' '); shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    all) shift ;;
    [ME][0-9]*) ids+=("$1"); shift ;;
    *) echo "usage: $0 [--table FILE] [--units FILE] [--team-benches LIST] [--jobs N] [--timeout S] [all | ID...]" >&2
       exit 2 ;;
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

# A test of the top level or of a unit bench in the team simulator, in the current folder; prints one
# runner-style result line. Unit benches run in two states from a random start, as Verilator runs them.
run_team() {
  local bench=$1 name=$2 work=build/team folder tests template top line build plusargs defines flags source object
  local objects=() vltstd command status
  if [ "$bench" = top ]; then
    folder=dv/tb top=tb_dh_mimo_top template=$TEAM_SIM_RUN
  else
    folder=dv/unit/$bench top=tb_$bench template=$TEAM_SIM_UNIT_RUN
  fi
  mkdir -p "$work"
  # A test line is "NAME PLUSARGS", or "@BUILD NAME PLUSARGS" for a build other than the default 4x4
  line=$(sed 's/#.*//' "$folder/tests.txt" | awk -v name="$name" '$1 == name || ($1 ~ /^@/ && $2 == name)')
  if [ -z "$line" ]; then
    echo "FAIL $bench/$name (no such test)"
    return
  fi
  build=4x4
  if [[ "$line" == @* ]]; then
    build=${line%% *}
    build=${build#@}
    line=${line#* }
  fi
  plusargs=$(echo "$line" | cut -s -d' ' -f2-)
  # The build's macros as the test runner reads them (shipped builds and dv/scripts/builds.txt)
  defines=$(python3 -c 'import sys; sys.path.insert(0, "dv/scripts"); import run_tests
d = run_tests.load_builds()[sys.argv[1]]
print(" ".join(f"+define+{k}" + (f"={v}" if v else "") for k, v in d.items()))' "$build") || {
    echo "FAIL $bench/$name (build failed: unknown build $build)"
    return
  }
  if [ -f "$folder/defines.f" ]; then
    defines="$defines $(sed 's#//.*##' "$folder/defines.f" | grep '^+define+' | tr '\n' ' ')"
  fi
  vltstd=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
  flags=(-O2 -std=gnu11 -fPIC "-I$vltstd" -Idv/cmodel)
  for define in $defines; do
    flags+=("-D${define#+define+}")
  done
  if [ -f "$folder/csrc.f" ]; then
    for source in $(sed 's#//.*##' "$folder/csrc.f"); do
      object=$work/$(basename "$source" .c).o
      cc "${flags[@]}" -c "$source" -o "$object" || { echo "FAIL $bench/$name (build failed: C model)"; return; }
      objects+=("$object")
    done
    cc -shared -o "$work/libdpi.so" "${objects[@]}" || { echo "FAIL $bench/$name (build failed: DPI library)"; return; }
  fi

  command=${template//\{top\}/$top}
  command=${command//\{seed\}/1}
  command=${command//\{cache\}/$work/cache}
  command=${command//\{defines\}/$defines +incdir+rtl}
  command=${command//\{files\}/$folder/files.f}
  if [ ${#objects[@]} -gt 0 ]; then
    command=${command//\{dpi\}/${TEAM_SIM_DPI//\{lib\}/$work/libdpi}}
  else
    command=${command//\{dpi\}/}
  fi
  command=${command//\{plusargs\}/$plusargs}

  # A unit bench prints no line of its own at its start, so its elaboration is checked first
  if [ "$bench" != top ] && ! timeout "$timeout" $command --lint-only > "$work/$name.elab.log" 2>&1 </dev/null; then
    echo "FAIL $bench/$name (build failed, see $work/$name.elab.log)"
    return
  fi
  timeout "$timeout" $command > "$work/$name.log" 2>&1 </dev/null
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "FAIL $bench/$name (time-out after $timeout s)"
  elif [ "$bench" = top ] && ! grep -q '^test ' "$work/$name.log"; then
    echo "FAIL $bench/$name (build failed, see $work/$name.log)"
  elif [ "$status" -eq 0 ] && grep -q '^TEST PASSED' "$work/$name.log" &&
    ! grep -E -q -i '%Error|Error:|\bERROR\b' "$work/$name.log"; then
    echo "PASS $bench/$name"
  else
    echo "FAIL $bench/$name (exit status $status, see $work/$name.log)"
    false
  fi
}
export -f run_team

# Whether a row's test runs in the team simulator
in_team() {
  local bench=${1%%/*} listed
  [ "$bench" = top ] && return 0
  for listed in $team_benches; do
    [ "$bench" = "$listed" ] && return 0
  done
  return 1
}

# The unchanged RTL against one test that the team simulator runs for some row
run_control() {
  local test=$1 copy=$out/control/${1//\//-} result
  rm -rf "$copy"
  mkdir -p "$copy"
  git archive HEAD | tar -xf - -C "$copy"
  result=$(cd "$copy" && run_team "${test%%/*}" "${test#*/}" 2>&1 | tail -n 1)
  echo "$result" > "$copy/result"
}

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
  if in_team "$test"; then
    (cd "$copy" && run_team "$bench" "$name") > "$log" 2>&1
  else
    (cd "$copy" && python3 dv/scripts/run_tests.py --jobs 1 --timeout "$timeout" --build-dir build/sim \
      --only "^${bench}\$" --filter "^${bench}/${name}\$") > "$log" 2>&1
  fi
  status=$?

  result=$(grep -E "^(PASS|FAIL) ${bench}/${name}(@[^ ]*)?( |$)" "$log" | head -n 1)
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

  if [ "$(cat "$copy/result")" = survived ]; then
    prove "$id" "$copy"
  fi
}

# A survivor's equivalence proof against the unchanged RTL, which the proof reads from reference/ in the
# mutant's copy: dv/mutants/equivalence/ID.equiv runs in the equivalence checker (TEAM_EQUIV_RUN, set by
# make), ID.eqy in eqy, each in the copy's proof/ folder. Writes proved or not proved to the copy's
# equivalence file, and the proof's verdict and seconds to the end of equivalence.log.
prove() {
  local id=$1 copy=$2 proof=dv/mutants/equivalence/$1 begin status="" verdict=""
  # M03's proof takes about 11 minutes on two cores, near a test's limit, so a proof gets twice that
  local limit=$((2 * timeout))
  [ -f "$copy/$proof.equiv" ] || [ -f "$copy/$proof.eqy" ] || return 0
  mkdir -p "$copy/reference"
  git archive HEAD rtl | tar -xf - -C "$copy/reference"
  rm -rf "$copy/proof" "$copy/equivalence"
  begin=$(date +%s)
  if [ -f "$copy/$proof.equiv" ] && [ -f "$copy/$proof.eqy" ]; then
    verdict="two proofs for one row"
  elif [ -f "$copy/$proof.equiv" ] && [ -z "$TEAM_EQUIV_RUN" ]; then
    verdict="no equivalence checker command (TEAM_EQUIV_RUN, set by make)"
  elif [ -f "$copy/$proof.equiv" ]; then
    (cd "$copy" && timeout "$limit" $TEAM_EQUIV_RUN --proof "$proof.equiv" --work "$(pwd)/proof") \
      > "$copy/equivalence.log" 2>&1 </dev/null
    status=$?
    verdict=$(tail -n 1 "$copy/equivalence.log")
    if [ "$status" -eq 0 ] && [[ "$verdict" == "PASS "* ]]; then
      verdict=PASS
    fi
  # eqy's sat strategy passes partitions that hold registers without checking them here (it passed a
  # fault in a register's next state), so a proof must use another strategy
  elif grep -E -q '^[[:space:]]*use[[:space:]]+sat([[:space:]]|$)' "$copy/$proof.eqy"; then
    verdict="the proof uses the sat strategy"
  else
    (cd "$copy" && TMPDIR=/tmp timeout "$limit" eqy -j "$jobs" -d proof "$proof.eqy") \
      > "$copy/equivalence.log" 2>&1 </dev/null
    status=$?
    verdict=$(grep -E 'DONE \((PASS|FAIL|UNKNOWN|ERROR)' "$copy/equivalence.log" | tail -n 1)
    if [ "$status" -eq 0 ] && [[ "$verdict" == *"DONE (PASS, rc=0)" ]] &&
      grep -q 'Successfully proved designs equivalent' "$copy/equivalence.log"; then
      verdict=PASS
    fi
  fi
  [ "$status" != 124 ] || verdict="time-out after $limit s"
  echo "${verdict:-no verdict (exit status $status)}, $(($(date +%s) - begin)) s" >> "$copy/equivalence.log"
  if [ "$verdict" = PASS ]; then
    echo "proved" > "$copy/equivalence"
  else
    echo "not proved" > "$copy/equivalence"
  fi
}
export -f run_one prove in_team run_control
export out timeout jobs root team_benches TEAM_EQUIV_RUN TEAM_SIM_RUN TEAM_SIM_UNIT_RUN TEAM_SIM_DPI

# Tests that the team simulator runs, each with its control run
team_tests=$(cut -f8 "$selected" | sort -u | while read -r test; do in_team "$test" && echo "$test"; done)
if [ -n "$team_tests" ] && { [ -z "$TEAM_SIM_RUN" ] || [ -z "$TEAM_SIM_UNIT_RUN" ]; }; then
  echo "ERROR: rows in the team simulator need its commands (TEAM_SIM_RUN and TEAM_SIM_UNIT_RUN, set by make)"
  exit 1
fi

# The control runs and the team simulator's rows first, as they take longest, then the rest; each in the
# background, at most jobs at once
ordered=$(mktemp)
trap 'rm -f "$selected" "$unlisted" "$ordered"' EXIT
while IFS=$'\t' read -r id unit file line class old new test; do
  if in_team "$test"; then rank=1; else rank=2; fi
  printf '%s\trow\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$rank" "$id" "$unit" "$file" "$line" "$class" "$old" "$new" "$test"
done < "$selected" | sort -s -t$'\t' -k1,1n > "$ordered.rows"
{
  for test in $team_tests; do
    printf '0\tcontrol\t%s\n' "$test"
  done
  cat "$ordered.rows"
} > "$ordered"
rm -f "$ordered.rows"

running=0
while IFS=$'\t' read -r rank kind id unit file line class old new test; do
  if [ "$kind" = control ]; then
    run_control "$id" &
  else
    run_one "$id" "$unit" "$file" "$line" "$old" "$new" "$test" &
  fi
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done < "$ordered"
wait

# A row in the team simulator is killed only where its test passed on the unchanged RTL there
for test in $team_tests; do
  control=$(cat "$out/control/${test//\//-}/result" 2>/dev/null)
  echo "control ${control:-FAIL $test (no result)}"
  if [[ "$control" != PASS* ]]; then
    while IFS=$'\t' read -r id unit file line class old new row_test; do
      if [ "$row_test" = "$test" ] && [ "$(cat "$out/$id/result" 2>/dev/null)" = killed ]; then
        echo "control-failed" > "$out/$id/result"
      fi
    done < "$selected"
  fi
done

# Outcomes. A survivor whose equivalence proof passed counts as proved. A survivor listed in
# dv/mutants/waivers.tsv (id, reason) counts neither way, and a table may waive at most two of its rows.
waived_rows=""
if [ -f dv/mutants/waivers.tsv ]; then
  waived_rows=$(awk -F'\t' 'NR == FNR { if ($2 != "") waiver[$1] = 1; next } FNR > 1 && ($1 in waiver) { print $1 }' \
    dv/mutants/waivers.tsv "$table")
fi
waiver_count=$(echo "$waived_rows" | grep -c .)
killed=0
proved=0
other=0
waived=0
printf '%-4s %-14s %-34s %-8s %-12s %s\n' id unit line class result test
while IFS=$'\t' read -r id unit file line class old new test; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo error)
  [ ! -f "$out/$id/line" ] || line=$(cat "$out/$id/line")
  if [ "$result" = survived ]; then
    if [ "$(cat "$out/$id/equivalence" 2>/dev/null)" = proved ]; then
      result=proved
    elif [ -f "$out/$id/equivalence" ]; then
      result=survived-unproved
    elif echo "$waived_rows" | grep -qx "$id" && [ "$waiver_count" -le 2 ]; then
      result=waived
    fi
  fi
  printf '%-4s %-14s %-34s %-8s %-12s %s\n' "$id" "$unit" "$file:$line" "$class" "$result" "$test"
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done < "$selected"
while IFS=$'\t' read -r id unit file line class old new test; do
  printf '%-4s %-14s %-34s %-8s %-12s %s\n' "$id" "$unit" "$file:$line" "$class" unit-not-listed "$test"
  other=$((other + 1))
done < "$unlisted"
if [ "$waiver_count" -gt 2 ]; then
  echo "ERROR: $table has $waiver_count waived rows, and at most 2 are allowed"
  other=$((other + 1))
fi
echo "$(grep -c . "$selected") of the $(awk 'NR > 1' "$table" | grep -c .) rows of $table run: $killed killed," \
  "$proved proved equivalent, $waived waived (reasons in dv/mutants/waivers.tsv), $other neither"
echo "$((killed + proved)) passed, $other failed"
[ "$other" -eq 0 ] && [ $((killed + proved)) -gt 0 ]
