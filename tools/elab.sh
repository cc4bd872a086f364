#!/usr/bin/env bash
# Design read with gatesyn lint
#
# Usage: tools/elab.sh LINT_OPTIONS...
# Runs gatesyn lint with the options given and fails on a refusal, and also on
# any SV-276 warning: a read that can pass the end of its array or vector
# gives x in simulation and any value in the netlist, which leaves the
# equivalence proof of the unit to a weaker form.
set -euo pipefail

log=$(mktemp)
trap 'rm -f "$log"' EXIT

# Read the design
set +e
gatesyn lint "$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
set -e
if [ "$status" != 0 ]; then
  echo "elab: gatesyn lint refused the design (status $status)" >&2
  exit 1
fi

# Refuse reads past the end
reads=$(grep -c 'SV-276' "$log" || true)
if [ "$reads" != 0 ]; then
  echo "elab: $reads read(s) can pass the end of an array or vector (SV-276)" >&2
  exit 1
fi
echo "elab: no refusal and no read past an end"
