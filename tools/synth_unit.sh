#!/usr/bin/env bash
# Unit synthesis at the ASAP7 slow corner
#
# Usage: tools/synth_unit.sh TOP [FILE_LIST]
# Runs gatesyn on one unit with the RVT slow-corner NLDM cells and the
# fakeram macros, under syn/unit.sdc, and prints cells, area, the slack of
# the layout estimate and its latest paths. Output goes to build/synth/TOP/.
# The netlist is then timed again in OpenSTA, with ideal clocks and no wires,
# as a check that does not rest on the synthesis estimate, for setup at the
# slow corner and, with HOLD=1, for hold at the fast one. gatesyn's own
# timing of the netlist is printed apart, and the run ends with the figures
# that judge it.
# Exit status: 0 when the estimate and OpenSTA both meet the clock; 1 on a
# constraint that gatesyn could not run (SDC-002), on a negative setup slack
# of either, on an estimate that cannot be read, on a missing OpenSTA, and on
# an OpenSTA run that fails or prints no slack; 2 on a usage error; 3 when
# STA=0 skipped OpenSTA and the estimate met, so the netlist is written but
# not judged.
# KEEP names modules that stay apart in the netlist, for figures by module.
# PARAMS sets top-level module parameters, as NAME=VALUE words.
# Environment: BLOCK_PORTS (the unit's ports that are ports of the block,
# read by syn/unit.sdc), SDC, THREADS, EFFORT, GOAL, MEM_MAX_BITS, OUT, STA
# (0 skips OpenSTA and ends with status 3), HOLD, KEEP, PARAMS.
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

# Refuse a run in which a constraint did not run
refuse_sdc_errors "$out/synth.log" "synth_unit: $top FAILED: a command of $sdc did not run"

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
gatesyn_slack=$(sed -nE 's/^worst slack (-?[0-9.]+).*/\1 ps/p' "$out/synth.log" | tail -1)

# Read the slack of the layout estimate from the last FLOW-040 note
# The note says "met with S ps to spare" or "missed by S ps" against a given
# clock, or "the period comes to P ps under a clock of C ps" under
# GOAL=speed. Any other wording fails, because no figure can be read.
failures=()
estimate=
period=
note=$(grep -E '\[FLOW-040\]' "$out/synth.log" | tail -1 || true)
met_re='clock( [^ ]+)? of ([0-9.]+) ps is met with ([0-9.]+) ps to spare'
missed_re='clock( [^ ]+)? of ([0-9.]+) ps is missed by ([0-9.]+) ps'
period_re='the period comes to ([0-9.]+) ps under a clock of ([0-9.]+) ps'
if [[ $note =~ $met_re ]]; then
  estimate=${BASH_REMATCH[3]}
elif [[ $note =~ $missed_re ]]; then
  estimate=-${BASH_REMATCH[3]}
elif [[ $note =~ $period_re ]]; then
  period=${BASH_REMATCH[1]}
  awk -v p="$period" -v c="${BASH_REMATCH[2]}" 'BEGIN { exit !(p > c) }' &&
    failures+=("the shortest period of the estimate, $period ps, is longer than the clock of ${BASH_REMATCH[2]} ps")
else
  failures+=("no slack of the layout estimate could be read from FLOW-040 in $out/synth.log")
fi
if [ -n "$estimate" ] && awk -v s="$estimate" 'BEGIN { exit !(s < 0) }'; then
  failures+=("the layout estimate misses the clock by ${estimate#-} ps")
fi

# Time the netlist again in OpenSTA
# A missing OpenSTA, a run that fails and a run that prints no slack are
# failures. STA=0 skips the run, and the script then ends with status 3, so
# an untimed netlist never passes.
sta_state=skipped
sta_setup=
sta_hold=
if [ "${STA:-1}" = 0 ]; then
  echo "synth_unit: OpenSTA skipped (STA=0)"
elif ! command -v sta >/dev/null; then
  sta_state=missing
  failures+=("OpenSTA (sta) is not on PATH, so the netlist was not timed")
else
  sta_state=ran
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
    echo "proc print_slack {label slack} {"
    echo "  if {abs(\$slack) > 1e-6} { puts \"\$label none\" } else { puts \"\$label [format %.1f [expr {\$slack * 1e12}]] ps\" }"
    echo "}"
    echo "print_slack {sta worst slack} [sta::worst_slack_cmd max]"
    echo "report_checks -scenes slow -path_delay max -digits 1 -fields {fanout cap slew input_pins}"
    if [ "${HOLD:-0}" = 1 ]; then
      echo "print_slack {sta worst hold slack} [sta::worst_slack_cmd min]"
      echo "set hold_ends [find_timing_paths -scenes fast -path_delay min -slack_max 0 -group_path_count 1000000]"
      echo "set macro_ends 0"
      echo "foreach path \$hold_ends { catch { if {[string match fakeram* [get_property [get_cells -of_objects [get_property \$path endpoint]] ref_name]]} { incr macro_ends } } }"
      echo "puts \"sta hold violations [llength \$hold_ends] endpoints, \$macro_ends at macro pins\""
      echo "report_checks -scenes fast -path_delay min -digits 1 -fields {fanout cap slew input_pins}"
      echo "puts \"sta register hold paths\""
      echo "report_checks -scenes fast -path_delay min -from [all_registers] -to [all_registers] -digits 1"
    fi
  } >"$sta_tcl"
  sta_status=0
  sta -no_init -exit "$sta_tcl" >"$out/sta.txt" 2>&1 || sta_status=$?
  echo "synth_unit: OpenSTA, ideal clocks and no wires ($out/sta.txt)"
  grep -E '^sta (worst|hold)|^Startpoint|^Endpoint' "$out/sta.txt" || true
  if [ "$sta_status" != 0 ]; then
    grep -E '^Error' "$out/sta.txt" | head -5 >&2 || true
    failures+=("OpenSTA ended with status $sta_status ($out/sta.txt)")
  fi
  sta_setup=$(sed -nE 's/^sta worst slack (-?[0-9.]+) ps$/\1/p' "$out/sta.txt")
  if [ -z "$sta_setup" ]; then
    failures+=("OpenSTA printed no setup slack ($out/sta.txt)")
  elif awk -v s="$sta_setup" 'BEGIN { exit !(s < 0) }'; then
    failures+=("OpenSTA setup slack is negative, $sta_setup ps")
  fi
  if [ "${HOLD:-0}" = 1 ]; then
    sta_hold=$(sed -nE 's/^sta worst hold slack (-?[0-9.]+) ps$/\1/p' "$out/sta.txt")
    [ -n "$sta_hold" ] || failures+=("OpenSTA printed no hold slack ($out/sta.txt)")
  fi
fi

# Print the figures that judge the netlist
in_ps() {
  if [ -n "$1" ]; then echo "$1 ps"; else echo none; fi
}
echo "synth_unit: figures of $top"
if [ -n "$period" ]; then
  printf '  %-44s %s\n' "shortest period by the layout estimate" "$period ps"
else
  printf '  %-44s %s\n' "setup slack by the layout estimate" "$(in_ps "$estimate")"
fi
case $sta_state in
  ran) printf '  %-44s %s\n' "OpenSTA setup slack, slow corner" "$(in_ps "$sta_setup")" ;;
  missing) printf '  %-44s %s\n' "OpenSTA setup slack, slow corner" "not run, no OpenSTA" ;;
  skipped) printf '  %-44s %s\n' "OpenSTA setup slack, slow corner" "not run (STA=0)" ;;
esac
if [ "$sta_state" = ran ] && [ "${HOLD:-0}" = 1 ]; then
  # Hold is timed before the clock tree and repaired in layout, so it is a
  # figure here and does not judge the netlist.
  printf '  %-44s %s\n' "OpenSTA hold slack, fast corner (not judged)" "$(in_ps "$sta_hold")"
fi
printf '  %-44s %s\n' "gatesyn's own slack (not a timing figure)" "${gatesyn_slack:-none}"

# Judge the netlist
if [ ${#failures[@]} != 0 ]; then
  for failure in "${failures[@]}"; do
    echo "synth_unit: $top: $failure" >&2
  done
  echo "synth_unit: $top FAILED" >&2
  exit 1
fi
if [ "$sta_state" = skipped ]; then
  echo "synth_unit: $top not judged: the estimate meets the clock, but OpenSTA was skipped (status 3)" >&2
  exit 3
fi
echo "synth_unit: $top meets the clock by the estimate and in OpenSTA"
