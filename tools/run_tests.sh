#!/usr/bin/env bash
# Make target runner
#
# Usage: run_tests.sh LABEL TARGET...
# Runs the targets in sub-makes, RUN_JOBS at a time (default 1), keeps going
# past failures, prints each target's output when it ends with one result
# line, and ends with the pass and fail counts. A failing target named in
# KNOWN_FAILING (listed with its reason in the README's known issues) is
# reported as KNOWN and counted as skipped.

set -u

label=$1
shift
make_cmd=${MAKE:-make}
jobs=${RUN_JOBS:-1}
log_dir=${BUILD:-build}/run_tests/$label

passed=0
failed=0
known=0
failed_targets=""
known_targets=""

# Refuse an empty list, since nothing would have been checked
if [ $# -eq 0 ]; then
  echo "[$label] FAIL no targets to run"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$log_dir"

# Run one target into its log and leave its status beside it
run_target() {
  local target=$1
  local start
  start=$(date +%s)
  if $make_cmd --no-print-directory "$target" > "$log_dir/$target.log" 2>&1; then
    echo "PASS $(($(date +%s) - start))" > "$log_dir/$target.status"
  else
    echo "FAIL $(($(date +%s) - start))" > "$log_dir/$target.status"
  fi
}

# Report one finished target
report() {
  local target=$1
  local result seconds
  read -r result seconds < "$log_dir/$target.status"
  cat "$log_dir/$target.log"
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif [[ " ${KNOWN_FAILING:-} " == *" $target "* ]]; then
    result=KNOWN
    known=$((known + 1))
    known_targets="$known_targets $target"
  else
    failed=$((failed + 1))
    failed_targets="$failed_targets $target"
  fi
  echo "[$label] $result $target ($seconds s)"
}

# Start the targets in order, at most jobs at a time, and report each in
# the order given
pending=()
for target in "$@"; do
  rm -f "$log_dir/$target.status"
  echo "[$label] RUN  $target"
  run_target "$target" &
  pending+=("$target")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  while [ ${#pending[@]} -gt 0 ] && [ -e "$log_dir/${pending[0]}.status" ]; do
    report "${pending[0]}"
    pending=("${pending[@]:1}")
  done
done
wait
for target in "${pending[@]}"; do
  report "$target"
done

# Summarize
if [ $failed -ne 0 ]; then
  echo "[$label] failed:$failed_targets"
fi
if [ $known -ne 0 ]; then
  echo "[$label] known failing:$known_targets"
fi
echo "$passed passed, $failed failed, $known skipped"
[ $failed -eq 0 ]
