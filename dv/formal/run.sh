#!/usr/bin/env bash
# ============================================================================
# run.sh : run one proof and check its status
# ============================================================================

set -u

name=$1
out=$2

for tool in sby yosys yices-smt2 bitwuzla yosys-abc; do
  command -v "$tool" > /dev/null || { echo "formal $name: missing tool $tool"; exit 1; }
done

mkdir -p "$out"
start=$(date +%s)
TIMEFORMAT='%U %S'
{ time sby -f -d "$out/$name" "dv/formal/$name.sby" > "$out/$name.log" 2>&1 ; } 2> "$out/$name.time"
code=$?
seconds=$(( $(date +%s) - start ))

# The machine is shared, so the CPU time of the prover says more than the clock.
cpu=$(awk '{ printf "%d", $1 + $2 }' "$out/$name.time" 2>/dev/null)

# Only a PASS in the status file counts. sby writes UNKNOWN for an open
# induction and ERROR for a parse failure, and either one fails here.
status=$(cut -d' ' -f1 "$out/$name/status" 2>/dev/null)
if [ "$code" -ne 0 ] || [ "$status" != "PASS" ]; then
  echo "formal $name: ${status:-no status} (sby exit $code) after ${seconds} s, ${cpu:-?} s CPU, see $out/$name.log"
  grep -E "failed assertion|ERROR|summary" "$out/$name.log" | tail -15
  exit 1
fi
mode=$(awk '$1 == "mode" { print $2 }' "dv/formal/$name.sby")
depth=$(awk '$1 == "depth" { print " depth " $2 }' "dv/formal/$name.sby")
engine=$(awk '/^\[engines\]/ { getline; print; exit }' "dv/formal/$name.sby")
echo "formal $name: PASS after ${seconds} s, ${cpu} s CPU ($mode$depth, $engine)"
