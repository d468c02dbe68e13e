#!/usr/bin/env bash
# Make target runner
#
# Usage: run_tests.sh LABEL TARGET...
# Runs each target in its own sub-make, keeps going past failures, prints
# one result line per target and ends with the pass and fail counts.

set -u

label=$1
shift
make_cmd=${MAKE:-make}

passed=0
failed=0
failed_targets=""

# Refuse an empty list, since nothing would have been checked
if [ $# -eq 0 ]; then
  echo "[$label] FAIL no targets to run"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run the targets in order
for target in "$@"; do
  echo "[$label] RUN  $target"
  start=$(date +%s)
  if $make_cmd --no-print-directory "$target"; then
    result=PASS
    passed=$((passed + 1))
  else
    result=FAIL
    failed=$((failed + 1))
    failed_targets="$failed_targets $target"
  fi
  echo "[$label] $result $target ($(($(date +%s) - start)) s)"
done

# Summarize
if [ $failed -ne 0 ]; then
  echo "[$label] failed:$failed_targets"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
