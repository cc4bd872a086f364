#!/usr/bin/env bash
# Gate-level simulation
#
# Usage: tools/gate_sim.sh
# Environment: GATES_BUILD (build/gates), NETLIST (a netlist to run instead of
# a new synthesis), RUNS (the run list, dv/gate/runs.txt), FILTER (regular
# expression on run names), TIMEOUT (seconds a run, 3600).
set -euo pipefail

build=${GATES_BUILD:-build/gates}
runs=${RUNS:-dv/gate/runs.txt}
timeout=${TIMEOUT:-3600}
cells=${FLOW_HOME:?FLOW_HOME must name the flow}/platforms/asap7/verilog/stdcell
mkdir -p "$build"

# Synthesize the whole design without the timing pass
netlist=${NETLIST:-}
if [ -z "$netlist" ]; then
  start=$(date +%s)
  # Status 3 means a netlist whose estimate met and that OpenSTA did not
  # time, which is what the simulation needs. make synth judges the timing.
  status=0
  OUT=$build/synth STA=0 tools/synth_top.sh >"$build/synth.txt" 2>&1 || status=$?
  if [ "$status" != 0 ] && [ "$status" != 3 ]; then
    tail -20 "$build/synth.txt" >&2
    echo "gate_sim: synthesis failed or missed the clock (status $status), log in $build/synth.txt" >&2
    exit 1
  fi
  netlist=$build/synth/xt_top.v
  grep -E '^(cells|registers) ' "$build/synth.txt" | sed 's/^/gate_sim: /'
  echo "gate_sim: synthesis done in $(($(date +%s) - start)) s, netlist $netlist"
fi
[ -f "$netlist" ] || {
  echo "gate_sim: no netlist $netlist" >&2
  exit 1
}

# Cell models of the kit, every RVT group and the empty physical cells
cell_models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [ -f "$model" ] || {
    echo "gate_sim: no cell model $model" >&2
    exit 1
  }
done

# Run every listed test
failed=0
count=0
summary=()
while read -r name design flist rest; do
  case $name in '' | '#'*) continue ;; esac
  if [ -n "${FILTER:-}" ] && ! [[ $name =~ $FILTER ]]; then
    continue
  fi

  # Take top, seed and plusargs from the owning folder's list when one is named
  folder=dv/gate
  if [ -f "$rest/tests.txt" ]; then
    folder=$rest
    line=$(awk -v name="$name" '$1 == name { $1 = ""; print; exit }' "$folder/tests.txt")
    [ -n "$line" ] || {
      echo "gate_sim: $name is not in $folder/tests.txt" >&2
      exit 1
    }
    rest=$line
  fi
  read -r top seed plusargs <<<"$rest"
  read -ra plusargs <<<"$plusargs"

  work=$build/runs/$name
  rm -rf "$work"
  mkdir -p "$work"
  count=$((count + 1))

  # Write the stimulus and expected results as the RTL run does
  if [ -f "$folder/gen.py" ]; then
    python3 "$folder/gen.py" --out "$work" --seed "$seed" "${plusargs[@]}" >"$work/gen.log" 2>&1 || {
      cat "$work/gen.log" >&2
      echo "FAIL $name (case generator failed)"
      failed=$((failed + 1))
      summary+=("$name FAIL")
      continue
    }
  fi

  case $design in
    gates) sources=("$netlist" "${cell_models[@]}" -nospecify) ;;
    rtl) sources=(-f rtl/xt.f) ;;
    *)
      echo "gate_sim: unknown design $design for $name" >&2
      exit 1
      ;;
  esac

  # Four-state run from unknown values, with no initial register values
  echo "gate_sim: $name on the $design, log in $work/sim.log"
  start=$(date +%s)
  status=0
  timeout "$timeout" poppy sim -f "$flist" "${sources[@]}" --top "$top" --seed "$seed" \
    --timescale 1ns/1ps "${plusargs[@]}" +seed="$seed" +cases="$work" >"$work/sim.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))
  if [ $status = 0 ] && grep -q 'TEST PASSED' "$work/sim.log" && ! grep -q 'TEST FAILED' "$work/sim.log"; then
    echo "PASS $name ($design, $seconds s)"
    summary+=("$name $design PASS $seconds s")
  else
    [ $status = 124 ] && echo "gate_sim: $name timed out after $timeout s"
    grep -E 'ERROR|TEST FAILED|[Ee]rror' "$work/sim.log" | head -20 || true
    echo "FAIL $name ($design, $seconds s, exit $status)"
    summary+=("$name $design FAIL $seconds s")
    failed=$((failed + 1))
  fi
done <"$runs"

# Report
echo "gate_sim: summary"
for row in "${summary[@]}"; do
  echo "  $row"
done
if [ $count = 0 ]; then
  echo "gate_sim: no run matched" >&2
  exit 1
fi
if [ $failed != 0 ]; then
  echo "gate_sim: $failed of $count runs failed" >&2
  exit 1
fi
echo "gate_sim: $count runs passed"
