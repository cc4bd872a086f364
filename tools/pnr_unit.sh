#!/usr/bin/env bash
# Unit layout at ASAP7
#
# Usage: tools/pnr_unit.sh UNIT [FILE_LIST]
# Synthesizes one unit with gatesyn, keeping the stages for eqcheck, and
# then runs the stock OpenROAD-flow-scripts flow on the netlist with laypnr
# as the router, under syn/layout/config.mk and syn/layout/constraint.sdc.
# Output goes to PNR_BUILD/UNIT/ (PNR_BUILD defaults to build/pnr):
#   synth/UNIT.v       netlist of synthesis
#   synth/stages/      inner stages of synthesis, for eqcheck
#   synth/files.f      sources and include folders, in the order read
#   synth/params.txt   top-level parameters, NAME=VALUE, one per line
#   results/asap7/UNIT/base/6_final.v   routed netlist
#   reports/asap7/UNIT/base/6_corners.rpt  figures of syn/layout/report.py
# Environment: BLOCK_PORTS (the unit's ports that are ports of the block, read
# by both constraint files), PNR_BUILD, PARAMS (NAME=VALUE words), TOP (the top module when
# it differs from UNIT, such as a lane at other parameters), NUM_CORES
# (default 4), FLOW_TARGET (default all), SYNTH (0 reuses the netlist), EFFORT,
# BOXES (child modules kept as black boxes, whose pins become ports of the
# layout; synth/UNIT.boxed.v keeps them and synth/boxes.json maps the pins).
set -euo pipefail
source "$(dirname "$0")/unit_common.sh"

unit=${1:?usage: tools/pnr_unit.sh UNIT [FILE_LIST]}
top=${TOP:-$unit}
build=${PNR_BUILD:-build/pnr}
cores=${NUM_CORES:-4}
target=${FLOW_TARGET:-all}
effort=${EFFORT:-2}
flow_home=${FLOW_HOME:?FLOW_HOME must name the flow}
repo=$(pwd)
work=$(realpath -m "$build/$unit")
synth=$work/synth

# Pick the unit's file list
if [ $# -ge 2 ]; then
  flist=$2
else
  flist=$(unit_flist "$unit")
fi
[ -f "$flist" ] || {
  echo "pnr_unit: no file list $flist" >&2
  exit 2
}

# Flatten the file list into sources and include folders
flist_split "$flist" "$repo/"

# Slow-corner cells first, the macros last
mapfile -t libs < <(slow_libs "$flow_home")

start=$(date +%s)
mkdir -p "$synth"

# Synthesize the unit, registers at the polarity of the source
if [ "${SYNTH:-1}" != 0 ] || [ ! -f "$synth/$unit.v" ]; then
  rm -rf "$synth/stages"
  {
    for dir in "${incdirs[@]}"; do
      echo "+incdir+$dir"
    done
    printf '%s\n' "${sources[@]}"
  } >"$synth/files.f"
  : >"$synth/params.txt"
  for param in ${PARAMS:-}; do
    echo "$param" >>"$synth/params.txt"
  done
  echo "$top" >"$synth/top.txt"
  : >"$synth/boxes.txt"
  for box in ${BOXES:-}; do
    echo "$box" >>"$synth/boxes.txt"
  done
  netlist=$synth/$unit.v
  [ -z "${BOXES:-}" ] || netlist=$synth/$unit.boxed.v
  tcl=$synth/run.tcl
  {
    for lib in "${libs[@]}"; do
      echo "read_liberty $lib"
    done
    echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
    echo "set_thread_count $cores"
    echo "set_memory_limit 4096"
    echo "set_design_rules -same_polarity"
    echo "set_reset_inputs rst_n"
    echo "set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}"
    printf 'read_rtl -top %s' "$top"
    if [ -n "${BOXES:-}" ]; then
      printf ' -boxes_by_parameters'
      printf ' -blackbox %s' ${BOXES}
    fi
    for dir in "${incdirs[@]}"; do
      printf ' -include %s' "$dir"
    done
    for param in ${PARAMS:-}; do
      printf ' -parameter %s' "$param"
    done
    printf ' %s' "${sources[@]}"
    echo
    echo "read_sdc $repo/syn/unit.sdc"
    echo "synthesize -effort $effort -goal balanced -stages $synth/stages"
    echo "report_results"
    echo "report_cell_usage > $synth/cells.txt"
    echo "write_netlist $netlist"
  } >"$tcl"
  echo "pnr_unit: synthesis of $unit${PARAMS:+ ($top $PARAMS)}, log in $synth/synth.log"
  if ! gatesyn "$tcl" >"$synth/synth.log" 2>&1; then
    grep -E 'ERROR|error' "$synth/synth.log" | head -20 >&2
    echo "pnr_unit: synthesis of $unit failed" >&2
    exit 1
  fi
  refuse_sdc_errors "$synth/synth.log" "pnr_unit: a command of syn/unit.sdc did not run in the synthesis of $unit"
  grep -E '^(cells|registers|area|worst slack) ' "$synth/synth.log" | sed 's/^/pnr_unit:   /' || true

  # Make the pins of the black boxes ports of the layout
  # The box declarations come from the reference writer, which names each
  # parameter set as synthesis does.
  if [ -n "${BOXES:-}" ]; then
    ref_args=(--top "$top" --boxes-by-parameters -o "$synth/boxes_ref.v" -f "$flist")
    for box in ${BOXES}; do
      ref_args+=(--blackbox "$box")
    done
    for param in ${PARAMS:-}; do
      ref_args+=(-G "$param")
    done
    gatesyn ref "${ref_args[@]}" >"$synth/boxes_ref.log" 2>&1 || {
      tail -n 5 "$synth/boxes_ref.log" >&2
      echo "pnr_unit: the box declarations of $unit could not be written" >&2
      exit 1
    }
    gatesyn json --top "$top" -o "$synth/$unit.boxed.json" "$netlist" >"$synth/json.log" 2>&1 || {
      tail -n 5 "$synth/json.log" >&2
      echo "pnr_unit: the netlist of $unit could not be read" >&2
      exit 1
    }
    python3 "$repo/syn/layout/box_ports.py" open --json "$synth/$unit.boxed.json" \
      --boxes "$synth/boxes_ref.v.boxes" --top "$top" \
      --map "$synth/boxes.json" -o "$synth/$unit.v" | sed 's/^/pnr_unit:   /'
    [ "${PIPESTATUS[0]}" = 0 ] || exit 1
  fi
  echo "pnr_unit: synthesis done in $(($(date +%s) - start)) s"
fi

# Run the stock flow with laypnr as the router
# A fresh netlist starts every stage again, so earlier results are removed.
# The hook tools/pnr_port_clock.tcl has the port clock follow the unit's tree.
rm -rf "$work/logs" "$work/objects" "$work/reports" "$work/results"
flow_log=$work/flow.log
echo "pnr_unit: layout of $unit on $cores cores, log in $flow_log"
flow_start=$(date +%s)
set +e
make -f "$flow_home/Makefile" \
  DESIGN_CONFIG="$repo/syn/layout/config.mk" \
  UNIT="$unit" \
  TOP="$top" \
  WORK_HOME="$work" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="$cores" \
  POST_FLOORPLAN_TCL="$repo/tools/pnr_port_clock.tcl" \
  "$target" 2>&1 | tee "$flow_log" |
  grep --line-buffered -E '^(Running |Elapsed time|\[ERROR|Error|make: \*\*\*)' |
  sed -u 's/^/pnr_unit:   /'
status=${PIPESTATUS[0]}
set -e
echo "pnr_unit: layout of $unit ended with status $status in $(($(date +%s) - flow_start)) s"
if [ "$status" != 0 ]; then
  grep -E '\[ERROR' "$flow_log" | tail -5 >&2
  exit 1
fi
echo "pnr_unit: routed netlist $work/results/asap7/$unit/base/6_final.v"
