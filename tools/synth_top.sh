#!/usr/bin/env bash
# Whole-design synthesis
#
# Usage: tools/synth_top.sh
# Runs tools/synth_unit.sh on xt_top from rtl/xt.f under syn/xt.sdc, with
# setup at the slow corner and hold at the fast corner in OpenSTA. Every
# unit that xt_top instantiates is kept apart in place, so the cell report
# gives figures by unit. Output goes to build/synth/xt_top/ (OUT overrides).
# The whole design runs at effort 3 (EFFORT overrides): at effort 2 the
# layout estimate missed by up to 3 % on paths that met in every unit.
# Exits with the status of tools/synth_unit.sh, so a negative setup slack
# fails.
set -euo pipefail

# Keep the units of the top apart
units=$(sed -nE 's/^\s*(xt_[a-z0-9_]+)\s+(#|u_).*/\1/p' rtl/top/xt_top.v | sort -u | tr '\n' ' ')
out=${OUT:-build/synth/xt_top}

# Keep the status of the unit script, which judges the timing, for the end
status=0
rm -f "$out/cells.txt"
SDC=${SDC:-syn/xt.sdc} EFFORT=${EFFORT:-3} HOLD=1 KEEP="${KEEP-$units}" OUT=$out \
  tools/synth_unit.sh xt_top rtl/xt.f || status=$?
if [ ! -f "$out/cells.txt" ]; then
  echo "synth_top: no cell report in $out" >&2
  exit 1
fi

# Print cells and area by unit
echo "synth_top: cells and area by unit ($out/cells.txt)"
awk '
  /^=== .* ===$/ { name = $2; macros = 0; next }
  $3 == "cells" && name != "" { cells = $1; area = $2 }
  $3 ~ /^fakeram/ { macros += $1 }
  /Chip area for/ && name != "" {
    if (name == "design") name = "whole design"
    printf "  %-16s %9d cells %12.1f um2 %4d macros\n", name, cells, area, macros
    name = ""
  }
' "$out/cells.txt"
exit "$status"
