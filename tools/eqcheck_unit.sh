#!/usr/bin/env bash
# Equivalence of a routed unit to its RTL
#
# Usage: tools/eqcheck_unit.sh UNIT [FILE_LIST]
# Proves the routed netlist of tools/pnr_unit.sh (PNR_BUILD/UNIT/) equal to
# the unit's RTL with eqcheck, at the parameters that synthesis used. The
# RAM macros are compared at their pins, and so are the black boxes of a
# unit laid out with BOXES, which go back into the routed netlist on the
# ports that stood for their pins. Exits 0 on a proof only.
# Environment: PNR_BUILD (default build/pnr), EQ_BUILD (work goes to
# EQ_BUILD/UNIT/, default PNR_BUILD/UNIT/eqcheck/), NETLIST (another routed
# netlist, such as an edited copy), EQ_WALL (seconds, default 3600), THREADS
# (default 2), CLOCKS (default clk), TOP (the top module when it differs from
# UNIT).
set -euo pipefail
source "$(dirname "$0")/unit_common.sh"

unit=${1:?usage: tools/eqcheck_unit.sh UNIT [FILE_LIST]}
top=${TOP:-$unit}
build=${PNR_BUILD:-build/pnr}
wall=${EQ_WALL:-3600}
threads=${THREADS:-2}
clocks=${CLOCKS:-clk}
flow_home=${FLOW_HOME:?FLOW_HOME must name the flow}
lef_dir=$flow_home/platforms/asap7/lef

products=$(realpath -m "$build/$unit")
synth=$products/synth
base=$products/results/asap7/$unit/base
netlist=$(realpath -m "${NETLIST:-$base/6_final.v}")
def=$base/6_final.def
if [ -n "${EQ_BUILD:-}" ]; then
  work=$(realpath -m "$EQ_BUILD/$unit")
else
  work=$products/eqcheck
fi

fail() {
  echo "eqcheck_unit: $unit FAILED: $*" >&2
  exit 1
}

# Check the products of the layout
for file in "$netlist" "$def" "$synth/files.f" "$synth/params.txt" "$synth/top.txt" \
  "$synth/stages/ladder.txt"; do
  [ -f "$file" ] || fail "missing $file (run make pnr UNIT=$unit first)"
done
[ "$(cat "$synth/top.txt")" = "$top" ] || fail "$synth/top.txt names $(cat "$synth/top.txt")"
params=$(tr '\n' ' ' <"$synth/params.txt" | sed 's/ *$//')
boxes=
if [ -s "$synth/boxes.txt" ]; then
  boxes=$(tr '\n' ' ' <"$synth/boxes.txt" | sed 's/ *$//')
  [ -f "$synth/boxes.json" ] || fail "missing $synth/boxes.json"
fi

# Pick the unit's file list
if [ $# -ge 2 ]; then
  flist=$2
else
  flist=$(unit_flist "$unit")
fi
[ -f "$flist" ] || fail "no file list $flist"

# Check that synthesis read the same files
# The reference is read from the repository, so a layout of other sources
# fails here rather than in the proof.
flist_split "$flist"
listed=()
for dir in "${incdirs[@]}"; do
  listed+=("+incdir+$(realpath -m "$dir")")
done
for source in "${sources[@]}"; do
  listed+=("$(realpath -m "$source")")
done
if ! diff <(printf '%s\n' "${listed[@]}") "$synth/files.f" >/dev/null; then
  diff <(printf '%s\n' "${listed[@]}") "$synth/files.f" | head -n 10 >&2 || true
  fail "synthesis read other files than $flist ($synth/files.f)"
fi

# Same cell libraries as synthesis, macros last
mapfile -t libs < <(slow_libs "$flow_home")

# Start a fresh work folder
# eqcheck refuses inputs in its working folder and paths through links, so
# every input is copied into in/ below the real folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd -P "$work" && pwd)
start=$(date +%s)
echo "eqcheck_unit: $unit${params:+ ($params)}${boxes:+ (black boxes $boxes)}, routed netlist $netlist, work in $work"

# Account for the cells the routed netlist leaves out
# The flow writes the routed netlist without its physical-only cells. Every
# master that the layout holds and the netlist lacks must have power pins
# alone, and every other master must appear in both equally often.
python3 - "$def" "$netlist" "$lef_dir" >"$work/physical.txt" <<'EOF' || fail "$(grep -m 3 '^mismatch' "$work/physical.txt")"
import collections
import glob
import re
import sys

def_file, netlist_file, lef_dir = sys.argv[1:4]

# Count placed masters
placed = collections.Counter()
with open(def_file) as stream:
    inside = False
    for line in stream:
        if line.startswith("COMPONENTS"):
            inside = True
        elif line.startswith("END COMPONENTS"):
            break
        elif inside:
            match = re.match(r"\s*-\s+\S+\s+(\S+)", line)
            if match:
                placed[match.group(1)] += 1

# Count instances of the routed netlist
written = collections.Counter()
with open(netlist_file) as stream:
    for line in stream:
        match = re.match(r"\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", line)
        if match and match.group(1) not in ("module", "input", "output", "wire", "inout"):
            written[match.group(1)] += 1

# Find the pins of each master
uses = collections.defaultdict(list)
for lef in sorted(glob.glob(f"{lef_dir}/*.lef")):
    macro = pin = None
    with open(lef) as stream:
        for line in stream:
            words = line.split()
            if not words:
                continue
            if words[0] == "MACRO":
                macro = words[1]
            elif words[0] == "PIN" and macro:
                pin = words[1]
                uses[macro].append([pin, "SIGNAL"])
            elif words[0] == "USE" and pin and macro:
                uses[macro][-1][1] = words[1].rstrip(";")
            elif words[0] == "END" and len(words) > 1:
                if words[1] == pin:
                    pin = None
                elif words[1] == macro:
                    macro = None

errors = []
dropped = {}
for master in sorted(set(placed) | set(written)):
    if placed[master] == written[master]:
        continue
    if written[master]:
        errors.append(f"{master}: {placed[master]} placed, {written[master]} in the netlist")
    elif master not in uses:
        errors.append(f"{master}: left out of the netlist and not found in {lef_dir}")
    else:
        logic = [pin for pin, use in uses[master] if use not in ("POWER", "GROUND")]
        if logic:
            errors.append(f"{master}: left out of the netlist but has pins {' '.join(logic)}")
        else:
            dropped[master] = placed[master]

macros = sum(count for master, count in written.items() if master.startswith("fakeram"))
print(f"placed instances {sum(placed.values())}, in the netlist {sum(written.values())}")
print(f"macros {macros}")
for master, count in dropped.items():
    print(f"left out, power pins only: {master} {count}")
for error in errors:
    print(f"mismatch: {error}")
sys.exit(1 if errors else 0)
EOF
dropped=$(awk '/^left out/ {sum += $NF} END {print sum + 0}' "$work/physical.txt")
macros=$(awk '/^macros/ {print $2}' "$work/physical.txt")
echo "eqcheck_unit: $dropped physical-only cells left out of the netlist, none with a signal pin ($work/physical.txt)"

# Copy the netlist and the stages of synthesis
# The black boxes go back on the ports that stood for their pins.
if [ -n "$boxes" ]; then
  python3 syn/layout/box_ports.py close --netlist "$netlist" --map "$synth/boxes.json" \
    -o "$work/in/net.v" | sed 's/^/eqcheck_unit: /'
  [ "${PIPESTATUS[0]}" = 0 ] || fail "the black boxes could not be put back"
else
  cp "$netlist" "$work/in/net.v"
fi
cp -rL "$synth/stages" "$work/in/stages"
for clock in $clocks; do
  grep -qE "^\s*input\s+(wire\s+)?$clock\s*[,;]" "$work/in/net.v" || fail "no clock input $clock in the netlist"
done

# Write the reference from the RTL at the same parameters
ref_args=(--top "$top" -o "$work/in/ref.v" --findings "$work/in/findings.txt" -f "$flist")
for lib in "${libs[@]}"; do
  ref_args+=(--lib "$lib")
done
for param in $params; do
  ref_args+=(-G "$param")
done
if [ -n "$boxes" ]; then
  ref_args+=(--boxes-by-parameters)
  for box in $boxes; do
    ref_args+=(--blackbox "$box")
  done
fi
gatesyn ref "${ref_args[@]}" >"$work/ref.log" 2>&1 || {
  tail -n 5 "$work/ref.log" >&2
  fail "the reference could not be written ($work/ref.log)"
}
notes=$(awk '$1 !~ /^(wire|memory|module|file|box)$/ {count[$1]++} END {for (kind in count) printf " %s %d", kind, count[kind]}' "$work/in/findings.txt")
echo "eqcheck_unit: reference written, findings:${notes:- none beyond names} ($work/in/findings.txt)"

# Check that every register clock of the RTL is a named clock
# shellcheck disable=SC2086
python3 - "$work/in/ref.v" $clocks <<'EOF' || fail "registers of the RTL take clocks that CLOCKS ($clocks) lacks"
import re
import sys

text = open(sys.argv[1]).read()
clocks = set(sys.argv[2:])
name = r"(\\\S+ |[A-Za-z_][\w$]*)"

# Follow plain assigns back to their source
alias = {}
for match in re.finditer(rf"assign\s+{name}\s*=\s*{name}\s*;", text):
    alias[match.group(1).strip()] = match.group(2).strip()
unknown = set()
for match in re.finditer(rf"\.CLK\(\s*{name}\s*\)", text):
    net = match.group(1).strip()
    seen = set()
    while net in alias and net not in seen:
        seen.add(net)
        net = alias[net]
    if net not in clocks:
        unknown.add(net)
for net in sorted(unknown):
    print(f"eqcheck_unit:   registers clocked by {net}")
sys.exit(1 if unknown else 0)
EOF

# Write the job and run the proof
# Registers are free and mode replace lets the netlist power up in any
# state that the RTL can also take, because data registers have no reset.
# An open value of the RTL (golden_x free) holds the netlist to every value
# it can take, so a read past the end of an array can leave the proof
# without an answer, which fails.
quote_list() {
  local first=1 word
  printf '['
  for word in "$@"; do
    [ $first = 1 ] || printf ', '
    printf "'%s'" "$word"
    first=0
  done
  printf ']'
}
prove() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: $(quote_list "${libs[@]}")"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    # shellcheck disable=SC2086
    echo "clock: $(quote_list $clocks)"
    echo "no_guess: true"
    echo "hints: ['in/stages']"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "budget_wall_s: $wall"
    echo "threads: $threads"
  } >"$work/job.yaml"
  echo "eqcheck_unit: proving $unit, at most $wall s on $threads threads, log in $work/eqcheck.log"
  rm -f "$work/report.json"
  set +e
  (cd "$work" && timeout $((wall + 300)) eqcheck --config job.yaml >eqcheck.out 2>&1)
  status=$?
  set -e
  grep -E 'Verdict|Found difference|diagnosis' "$work/eqcheck.out" | head -n 20 |
    sed -E 's/^(\[[^]]*\] ){3}//; s/^/eqcheck_unit:   /' || true
}
prove

seconds=$(($(date +%s) - start))
case $status in
  0) ;;
  1) fail "not equivalent after $seconds s ($work/eqcheck.log)" ;;
  2) fail "no answer after $seconds s, which is not a proof ($work/eqcheck.log)" ;;
  3) fail "the routed netlist was refused ($work/eqcheck.out)" ;;
  4) fail "the job, a library or the reference was refused ($work/eqcheck.out)" ;;
  124) fail "stopped after $seconds s with no verdict" ;;
  *) fail "eqcheck could not run, status $status ($work/eqcheck.out)" ;;
esac

# Read the report and refuse a proof that compared nothing
python3 - "$work/report.json" "$macros" "$boxes" <<'EOF' || fail "the report does not show a complete proof ($work/report.json)"
import json
import sys

report = json.load(open(sys.argv[1]))
macros = int(sys.argv[2])
boxes = sys.argv[3].split()
comparison = report["comparison"]
counted = report["counted"]
problems = []
if report["verdict"] != "EQUIVALENT" or report["exit_code"] != 0 or report["end"] != "pass":
    problems.append(f"verdict {report['verdict']}, end {report['end']}")
if counted["outputs_compared"] == 0:
    problems.append("no output compared")
if comparison["compare_points_compared"] != comparison["compare_points_comparable"]:
    problems.append("compare points left unchecked")
for design in report["designs"]:
    points = design["compare_points"]
    if points["one_sided"] or design["free_variables"]["one_sided"]:
        problems.append(f"{design['role']} has points without a partner")
    if points["open"] or points["broken"]:
        problems.append(f"{design['role']} has open or broken points")
if any(counted["instances_dropped"]):
    problems.append(f"instances dropped {counted['instances_dropped']}")
if macros and counted["box_pins_compared"] == 0:
    problems.append(f"{macros} macros but no macro pin compared")
if boxes and counted["box_pins_compared"] == 0:
    problems.append("black boxes but no box pin compared")
stores = counted["stores"]
print(
    f"eqcheck_unit:   {counted['outputs_compared']} outputs and "
    f"{counted['box_pins_compared']} macro and box pins compared, registers "
    f"{stores[0]} in the RTL and {stores[1]} in the netlist"
)
for problem in problems:
    print(f"eqcheck_unit:   {problem}")
sys.exit(1 if problems else 0)
EOF
echo "eqcheck_unit: $unit EQUIVALENT in $seconds s"
