#!/usr/bin/env bash
# Layout of the units in syn/units.txt: gatesyn per unit, then laypnr under the OpenROAD flow
# Words: build_dir file_list threads cores units liberty...
set -u
if [ $# -lt 6 ]; then
  echo "usage: tools/pnr.sh BUILD_DIR FILE_LIST THREADS CORES 'UNITS' LIB..." >&2
  exit 2
fi
build=$1
file_list=$2
threads=$3
cores=$4
units=$5
shift 5
root=$(pwd)
laypnr=$(command -v "${LAYPNR:-laypnr}") || { echo "ERROR: laypnr not found"; exit 1; }
command -v "${GATESYN:-gatesyn}" >/dev/null || { echo "ERROR: gatesyn not found"; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "ERROR: FLOW_HOME is not set"; exit 1; }
[ -n "$units" ] || units=$(awk '!/^#/ && NF {print $1}' syn/units.txt)

failed=""
for unit in $units; do
  line=$(awk -v unit="$unit" '$1 == unit' syn/units.txt)
  if [ -z "$line" ]; then
    echo "ERROR: unit $unit is not listed in syn/units.txt"
    failed="$failed $unit"
    continue
  fi
  read -r name module parameters <<< "$line"
  work=$root/$build/pnr/$name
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

  # The flow, with the netlist in place of its own synthesis
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" DH_TOP="$top" \
    DH_UNIT="$name" OPENROAD_EXE="$laypnr" SYNTH_NETLIST_FILES="$work/synth/netlist.v" NUM_CORES="$cores" \
    > "$work/flow.log" 2>&1
  status=$?
  end=$(date +%s)
  echo "synthesis $((synth_end - begin)) s, layout $((end - synth_end)) s, flow exit $status" \
    | tee "$work/wall_time.txt"
  [ $status -eq 0 ] || { tail -n 20 "$work/flow.log"; failed="$failed $name"; }
done

python3 syn/check_layout.py --work "$build/pnr" $units || failed="$failed check"
[ -z "$failed" ] || { echo "ERROR: layout failed:$failed"; exit 1; }
