#!/usr/bin/env bash
# Layout of the units of each block's unit list: gatesyn per unit, then laypnr under the OpenROAD flow
# Words: build_dir threads cores 'units' 'list:file_list ...' liberty...
set -u
if [ $# -lt 6 ]; then
  echo "usage: tools/pnr.sh BUILD_DIR THREADS CORES 'UNITS' 'UNIT_LIST:FILE_LIST ...' LIB..." >&2
  exit 2
fi
build=$1
threads=$2
cores=$3
requested=$4
lists=$5
shift 5
root=$(pwd)
case $build in
  /*) ;;
  *) build=$root/$build ;;
esac
laypnr=$(command -v "${LAYPNR:-laypnr}") || { echo "ERROR: laypnr not found"; exit 1; }
command -v "${GATESYN:-gatesyn}" >/dev/null || { echo "ERROR: gatesyn not found"; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "ERROR: FLOW_HOME is not set"; exit 1; }

# Each unit with the file list of its block, in list order; every requested unit must be listed
failed=""
plan=()
unit_lists=()
for entry in $lists; do
  list=${entry%%:*}
  file_list=${entry#*:}
  [ -f "$list" ] || { echo "ERROR: no unit list $list"; exit 1; }
  [ -f "$file_list" ] || { echo "ERROR: no file list $file_list"; exit 1; }
  unit_lists+=("$list")
  for name in $(awk '!/^#/ && NF {print $1}' "$list"); do
    if [ -z "$requested" ] || [[ " $requested " == *" $name "* ]]; then
      plan+=("$name:$list:$file_list")
    fi
  done
done
for name in $requested; do
  [[ " ${plan[*]} " == *" $name:"* ]] || { echo "ERROR: unit $name is not in any unit list"; failed="$failed $name"; }
done

units=""
for item in "${plan[@]}"; do
  IFS=: read -r name list file_list <<< "$item"
  units="$units $name"
  read -r _ module parameters <<< "$(awk -v unit="$name" '$1 == unit' "$list")"
  work=$build/pnr/$name
  rm -rf "$work"
  mkdir -p "$work/synth"
  begin=$(date +%s)

  # Synthesis of the unit alone; a layout group of several units has its own top in syn/
  echo "== $name: synthesis of $module $parameters"
  echo "-f $file_list" > "$work/synth/files.f"
  [ ! -f "syn/$module.sv" ] || echo "syn/$module.sv" >> "$work/synth/files.f"
  "${GATESYN:-gatesyn}" --run-record "$work/synth/record.json" tools/synth.tcl "$module $parameters" "$work/synth/files.f" \
    syn/constraints.sdc "$work/synth" "$threads" "$@" > "$work/synth/synth.log" 2>&1
  status=$?
  if ! python3 tools/check_record.py "$work/synth/record.json" $status; then
    failed="$failed $name"
    continue
  fi
  top=$module
  grep -q "^module $module(" "$work/synth/netlist.v" ||
    top=$(sed -n 's/^module \([A-Za-z0-9_$]*\).*/\1/p' "$work/synth/netlist.v" | tail -n 1)
  echo "== $name: layout of $top ($(date +%H:%M))"
  synth_end=$(date +%s)

  # The flow, with the netlist in place of its own synthesis, and the router's wiring check for the
  # corner report
  DH_WIRING_CHECK="$root/tools/wiring_check.tcl" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" DH_TOP="$top" \
    DH_UNIT="$name" OPENROAD_EXE="$laypnr" SYNTH_NETLIST_FILES="$work/synth/netlist.v" NUM_CORES="$cores" \
    > "$work/flow.log" 2>&1
  status=$?
  end=$(date +%s)
  echo "synthesis $((synth_end - begin)) s, layout $((end - synth_end)) s, flow exit $status" \
    | tee "$work/wall_time.txt"
  [ $status -eq 0 ] || { tail -n 20 "$work/flow.log"; failed="$failed $name"; }
done

[ -z "$units" ] || python3 syn/check_layout.py --work "$build/pnr" ${unit_lists[@]/#/--units } $units ||
  failed="$failed check"
[ -n "$units" ] || { echo "ERROR: no unit to lay out"; failed="$failed none"; }
[ -z "$failed" ] || { echo "ERROR: layout failed:$failed"; exit 1; }
