#!/usr/bin/env bash
# Run one SymbiYosys proof
#
# Usage: prove.sh NAME SCRIPT TASK BUILD_DIR TIMEOUT
# TASK is "-" for a script without tasks. A prove task passes only on a
# proof. A bmc task passes only when it checked every step up to its depth
# with no failure, and its depth is printed. A counterexample, an unknown
# result, an error, a missing tool or the timeout fails the run.

set -u

name=$1
script=$2
task=$3
build=$4
limit=$5
[ "$task" = - ] && task=

work=$build/$name
log=$build/$name.log
mkdir -p "$build"

# Fail when the tools are missing
for tool in ${SBY:-sby} yosys; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal $name: FAIL ($tool not found)"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

echo "formal $name: proving"
start=$(date +%s)
timeout "$limit" ${SBY:-sby} -f -d "$work" "dv/formal/$script.sby" $task > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

# Read the mode, depth and engine that the task ran with
config=$work/config.sby
mode=$(sed -n 's/^mode[[:space:]]\+//p' "$config" 2> /dev/null | head -n 1)
depth=$(sed -n 's/^depth[[:space:]]\+//p' "$config" 2> /dev/null | head -n 1)
engine=$(sed -n '/^\[engines\]/,/^\[/{/^[a-z]/p}' "$config" 2> /dev/null | head -n 1)

# Judge the run
verdict=
if [ $status -eq 124 ]; then
  verdict="FAIL (ran past $limit s)"
elif [ $status -ne 0 ] || ! grep -q 'DONE (PASS, rc=0)' "$log"; then
  result=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
  verdict="FAIL (${result:-no result}, $(grep -c 'Assert failed' "$log") failed assertions)"
elif [ "$mode" = prove ] && grep -q 'successful proof by k-induction' "$log"; then
  verdict="PASS (proved by k-induction at depth ${depth:-20}, $engine)"
elif [ "$mode" = prove ]; then
  verdict="PASS (proved, $engine)"
elif [ "$mode" = bmc ] && [ -n "$depth" ]; then
  # Every step up to the depth must have been checked
  last=$((depth - 1))
  if grep -q "Checking assertions in step $last\.\." "$log"; then
    verdict="PASS (bounded, depth $depth, no failure, $engine)"
  else
    verdict="FAIL (bmc stopped before step $last of depth $depth)"
  fi
else
  verdict="FAIL (mode '${mode:-none}' not understood)"
fi

echo "formal $name: $verdict, $seconds s, log $log"
case $verdict in
  PASS*)
    echo "1 passed, 0 failed"
    ;;
  *)
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac
