#!/usr/bin/env bash
# usage: run.sh PROOF OUT [ROOT]
# Runs one proof of bc_proofs.sby on the sources below ROOT (the repository by
# default) in the folder OUT, and writes PASS or FAIL with the solver's time
# and step count to OUT/result.
set -u -o pipefail

proof=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "${3:-$here/../..}" && pwd)
limit=${FORMAL_TIMEOUT:-480}

rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd)

{
  echo "-D FORMAL -D SYNTHESIS -D PROOF_STEP_PORTS --top bc_formal_top"
  echo "--blackboxed-module bc_formal_step"
  for list in "$root/dv/macros/macros.f" "$root/rtl/bc_top.f"; do
    while read -r file; do
      [ -n "$file" ] && echo "$root/$file"
    done < "$list"
  done
  echo "$root/dv/bind/bc_proof_checker.sv"
  echo "$root/dv/formal/bc_formal_step.v"
  echo "$root/dv/formal/bc_formal_top.sv"
} > "$out/sources.f"
cp "$here/bc_proofs.sby" "$root/dv/formal/bc_formal_step.v" "$out/"

start=$(date +%s)
cd "$out"
TMPDIR=/tmp timeout "$limit" sby -f bc_proofs.sby "$proof" > sby.log 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

verdict=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' sby.log | tail -1)
steps=$(sed -n 's/.*Checking assertions in step \([0-9]*\)\..*/\1/p' sby.log | tail -1)
if [ $status -eq 124 ]; then
  echo "FAIL $proof timed out after $limit s" > result
elif [ "$verdict" = PASS ] && [ $status -eq 0 ]; then
  echo "PASS $proof ${seconds} s, steps 0 to ${steps:-?}" > result
elif [ "$verdict" = FAIL ]; then
  trace=$(sed -n 's/.*counterexample trace: \(.*\)/\1/p' sby.log | head -1)
  echo "FAIL $proof ${seconds} s, counterexample ${trace:-missing}" > result
else
  echo "FAIL $proof ${seconds} s, no verdict (${verdict:-none}, exit $status)" > result
fi
cat result
