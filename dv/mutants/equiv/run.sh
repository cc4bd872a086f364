#!/bin/sh
# Rerun every equivalence proof listed in equivalent.tsv
set -u
cd "$(dirname "$0")/../../.." || exit 1
status=0
for id in $(tail -n +2 dv/mutants/equivalent.tsv | cut -f1); do
  echo "proving $id"
  mkdir -p "build/equiv/$id"
  gate=$(grep -o "build/equiv/$id/[A-Za-z0-9_]*_gate\.v" "dv/mutants/equiv/$id/proof.sby")
  if ! python3 dv/mutants/equiv/make_gate.py "$id" "$gate"; then
    echo "NOT PROVED $id: the mutant could not be written"
    status=1
    continue
  fi
  sby -f "dv/mutants/equiv/$id/proof.sby" -d "build/equiv/$id/run" > "build/equiv/$id/sby.log" 2>&1
  if [ "$(cut -d' ' -f1 "build/equiv/$id/run/status" 2>/dev/null)" = "PASS" ]; then
    echo "PROVED $id"
  else
    echo "NOT PROVED $id (see build/equiv/$id/sby.log)"
    status=1
  fi
done
exit $status
