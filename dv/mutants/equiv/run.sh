#!/bin/sh
# Rerun the equivalence proofs of the given rows, or of every row of equivalent.tsv
set -u
cd "$(dirname "$0")/../../.." || exit 1

# Prove one row, and check that its vacuity run fails where it has one
prove() {
  id=$1
  mkdir -p "build/equiv/$id"
  gate=$(grep -o "build/equiv/$id/[A-Za-z0-9_]*_gate\.v" "dv/mutants/equiv/$id/proof.sby")
  if ! python3 dv/mutants/equiv/make_gate.py "$id" "$gate" > "build/equiv/$id/gate.log" 2>&1; then
    echo "NOT PROVED $id: the mutant could not be written"
    return 1
  fi
  sby -f "dv/mutants/equiv/$id/proof.sby" -d "build/equiv/$id/run" > "build/equiv/$id/sby.log" 2>&1
  if [ "$(cut -d' ' -f1 "build/equiv/$id/run/status" 2>/dev/null)" != "PASS" ]; then
    echo "NOT PROVED $id (see build/equiv/$id/sby.log)"
    return 1
  fi
  if [ -f "dv/mutants/equiv/$id/vacuity.sby" ]; then
    sby -f "dv/mutants/equiv/$id/vacuity.sby" -d "build/equiv/$id/vacuity" > "build/equiv/$id/vacuity.log" 2>&1
    if [ "$(cut -d' ' -f1 "build/equiv/$id/vacuity/status" 2>/dev/null)" != "FAIL" ]; then
      echo "NOT PROVED $id: the vacuity run did not fail (see build/equiv/$id/vacuity.log)"
      return 1
    fi
  fi
  echo "PROVED $id"
}

# Run the rows in parallel and collect their verdicts
ids=${*:-$(tail -n +2 dv/mutants/equivalent.tsv | cut -f1)}
for id in $ids; do
  echo "proving $id"
  mkdir -p "build/equiv/$id"
  prove "$id" > "build/equiv/$id/verdict" 2>&1 &
done
wait
status=0
for id in $ids; do
  cat "build/equiv/$id/verdict"
  grep -q "^PROVED $id\$" "build/equiv/$id/verdict" || status=1
done
exit $status
