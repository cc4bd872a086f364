#!/usr/bin/env bash
# Unit synthesis at the ASAP7 slow corner
#
# Usage: tools/synth_unit.sh TOP [FILE_LIST]
# Runs gatesyn on one unit with the RVT slow-corner NLDM cells and the
# fakeram macros, under syn/unit.sdc, and prints cells, area, the slack of
# the layout estimate and its latest paths. Output goes to build/synth/TOP/.
# With OpenSTA on PATH the netlist is also timed there, with ideal clocks
# and no wires, as a check that does not rest on the synthesis estimate,
# for setup at the slow corner and, with HOLD=1, for hold at the fast one.
# gatesyn's own timing of the netlist is printed apart, and the run ends
# with the figures that judge it.
# KEEP names modules that stay apart in the netlist, for figures by module.
# PARAMS sets top-level module parameters, as NAME=VALUE words.
# Environment: SDC, THREADS, EFFORT, GOAL, MEM_MAX_BITS, OUT, STA (0 skips),
# HOLD, KEEP, PARAMS.
set -euo pipefail
source "$(dirname "$0")/unit_common.sh"

top=${1:?usage: tools/synth_unit.sh TOP [FILE_LIST]}
sdc=${SDC:-syn/unit.sdc}
threads=${THREADS:-8}
effort=${EFFORT:-2}
goal=${GOAL:-balanced}
mem_max_bits=${MEM_MAX_BITS:-4096}
flow_home=${FLOW_HOME:?FLOW_HOME must name the flow}

# Pick the unit's file list
if [ $# -ge 2 ]; then
  flist=$2
else
  flist=$(unit_flist "$top")
fi
[ -f "$flist" ] || {
  echo "synth_unit: no file list $flist" >&2
  exit 2
}

out=${OUT:-build/synth/$top}
mkdir -p "$out"

# Flatten the file list into sources and include folders
flist_split "$flist"

# Slow-corner cells first, the macros last
mapfile -t libs < <(slow_libs "$flow_home")

# Fast-corner cells for hold, the macros have one corner only
fast_libs=("${libs[@]//_SS_/_FF_}")

# Write the run script
tcl=$out/run.tcl
{
  for lib in "${libs[@]}"; do
    echo "read_liberty $lib"
  done
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
  echo "set_thread_count $threads"
  echo "set_memory_limit $mem_max_bits"
  echo "set_design_rules -same_polarity"
  echo "set_reset_inputs rst_n"
  [ -z "${KEEP:-}" ] || echo "set_keep_hierarchy -in_place {$KEEP}"
  printf 'read_rtl -top %s' "$top"
  for dir in "${incdirs[@]}"; do
    printf ' -include %s' "$dir"
  done
  for param in ${PARAMS:-}; do
    printf ' -parameter %s' "$param"
  done
  printf ' %s' "${sources[@]}"
  echo
  echo "read_sdc $sdc"
  echo "synthesize -effort $effort -goal $goal"
  echo "report_results"
  echo "report_checks -path_count 1 > $out/worst_path.txt"
  echo "report_checks -path_count 20 -format end > $out/endpoints.txt"
  echo "report_estimate -path_count 4 > $out/estimate.txt"
  echo "report_cell_usage > $out/cells.txt"
  echo "write_netlist $out/$top.v"
} >"$tcl"

echo "synth_unit: $top from $flist under $sdc, log in $out/synth.log"
start=$(date +%s)
if ! gatesyn "$tcl" >"$out/synth.log" 2>&1; then
  grep -E 'ERROR|error' "$out/synth.log" | head -20 >&2
  echo "synth_unit: $top failed" >&2
  exit 1
fi
echo "synth_unit: done in $(($(date +%s) - start)) s"

# Summarize
echo "synth_unit: result by the layout estimate"
grep -E 'FLOW-04[0-2]|FLOW-046|SDC-00|SEQ-0|LIB-0' "$out/synth.log" || true
echo "synth_unit: size of the netlist"
grep -E '^(cells|registers|area) ' "$out/synth.log" || true
echo "synth_unit: latest paths of the estimate ($out/estimate.txt)"
grep -E '^Path from' "$out/estimate.txt" || true

# Print gatesyn's own timing apart from OpenSTA's
# gatesyn's report_checks adds a wire by fan-out to every net before layout
# buffers any, so its slack lies far below both the estimate and OpenSTA on
# the same cells. It is kept for its paths and is not a timing figure.
echo "synth_unit: gatesyn netlist timing, ideal clock, wires by fan-out, no buffers ($out/worst_path.txt)"
grep -E '^(worst slack|total negative slack) ' "$out/synth.log" | sed 's/^/gatesyn /' || true
cat "$out/worst_path.txt"
estimate=$(sed -nE 's/.*FLOW-040.* met with (-?[0-9.]+ ps) to spare.*/\1/p' "$out/synth.log" | tail -1)
gatesyn_slack=$(sed -nE 's/^worst slack (-?[0-9.]+).*/\1 ps/p' "$out/synth.log" | tail -1)

# Time the netlist again in OpenSTA
sta_ran=0
if [ "${STA:-1}" != 0 ] && command -v sta >/dev/null; then
  sta_ran=1
  sta_tcl=$out/sta.tcl
  {
    if [ "${HOLD:-0}" = 1 ]; then
      echo "define_corners slow fast"
      for lib in "${fast_libs[@]}"; do
        echo "read_liberty -corner fast $lib"
      done
    else
      echo "define_corners slow"
    fi
    for lib in "${libs[@]}"; do
      echo "read_liberty -corner slow $lib"
    done
    echo "read_verilog $out/$top.v"
    echo "link_design $top"
    echo "read_sdc $sdc"
    echo "puts \"sta worst slack [format %.1f [expr {[sta::worst_slack_cmd max] * 1e12}]] ps\""
    echo "report_checks -scenes slow -path_delay max -digits 1 -fields {fanout cap slew input_pins}"
    if [ "${HOLD:-0}" = 1 ]; then
      echo "puts \"sta worst hold slack [format %.1f [expr {[sta::worst_slack_cmd min] * 1e12}]] ps\""
      echo "set hold_ends [find_timing_paths -scenes fast -path_delay min -slack_max 0 -group_path_count 1000000]"
      echo "set macro_ends 0"
      echo "foreach path \$hold_ends { catch { if {[string match fakeram* [get_property [get_cells -of_objects [get_property \$path endpoint]] ref_name]]} { incr macro_ends } } }"
      echo "puts \"sta hold violations [llength \$hold_ends] endpoints, \$macro_ends at macro pins\""
      echo "report_checks -scenes fast -path_delay min -digits 1 -fields {fanout cap slew input_pins}"
      echo "puts \"sta register hold paths\""
      echo "report_checks -scenes fast -path_delay min -from [all_registers] -to [all_registers] -digits 1"
    fi
  } >"$sta_tcl"
  sta -no_init -exit "$sta_tcl" >"$out/sta.txt" 2>&1 || true
  echo "synth_unit: OpenSTA, ideal clocks and no wires ($out/sta.txt)"
  grep -E '^sta (worst|hold)|^Startpoint|^Endpoint' "$out/sta.txt" || echo "synth_unit: OpenSTA gave no result"
fi

# Print the figures that judge the netlist
echo "synth_unit: figures of $top"
printf '  %-44s %s\n' "setup slack by the layout estimate" "${estimate:-not met (FLOW-040)}"
if [ "$sta_ran" = 1 ]; then
  sta_setup=$(sed -nE 's/^sta worst slack (.*)$/\1/p' "$out/sta.txt")
  printf '  %-44s %s\n' "OpenSTA setup slack, slow corner" "${sta_setup:-none}"
  if [ "${HOLD:-0}" = 1 ]; then
    sta_hold=$(sed -nE 's/^sta worst hold slack (.*)$/\1/p' "$out/sta.txt")
    printf '  %-44s %s\n' "OpenSTA hold slack, fast corner" "${sta_hold:-none}"
  fi
fi
printf '  %-44s %s\n' "gatesyn's own slack (not a timing figure)" "${gatesyn_slack:-none}"
