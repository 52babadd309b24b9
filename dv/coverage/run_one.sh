#!/usr/bin/env bash
# One coverage run, called as run_one.sh output name simulator seed time-limit [plusargs]
set -uo pipefail

out=$1 name=$2 sim=$3 seed=$4 limit=$5
shift 5
dir=$out/run/$name
mkdir -p "$dir"

# The random start state of the design is drawn from the test seed
echo "$sim +verilator+seed+$seed +verilator+rand+reset+2 +verilator+coverage+file+$dir/coverage.dat $*" >"$dir/command"
start=$(date +%s)
status=0
timeout "$limit" "$out/$sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$dir/coverage.dat" "$@" >"$dir/sim.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ "$status" -eq 0 ] && grep -q '^PASS' "$dir/sim.log" && [ -s "$dir/coverage.dat" ]; then
  result=pass
elif [ "$status" -eq 124 ]; then
  result=timeout
else
  result=fail
fi
echo "$result" >"$dir/result"
echo "$seconds" >"$dir/seconds"
echo "coverage run $name: $result in $seconds s"
