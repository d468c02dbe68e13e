#!/usr/bin/env bash
# Make target runner
#
# Usage: run_tests.sh LABEL TARGET[@AFTER]...
# Runs the targets in sub-makes, RUN_JOBS at a time (default 1), keeps going
# past failures and prints each target's output with one result line as it
# ends. A target written TARGET@AFTER starts once AFTER has ended, and fails
# without running when AFTER failed. A failing target named in KNOWN_FAILING
# (each listed with its reason in the README's known issues) is reported as
# KNOWN. The last line is "N passed, N failed", where known failures count
# in neither.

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
start=$(date +%s)

# Refuse an empty list, since nothing would have been checked
if [ $# -eq 0 ]; then
  echo "[$label] FAIL no targets to run"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$log_dir"

declare -A after
declare -A result
pending=()
for spec in "$@"; do
  target=${spec%%@*}
  after[$target]=""
  if [[ $spec == *@* ]]; then
    after[$target]=${spec#*@}
  fi
  pending+=("$target")
  rm -f "$log_dir/$target.status"
done

# Run one target into its log and leave its status beside it. Lists inside
# the target run one at a time, as the targets here already fill the cores.
run_target() {
  local target=$1
  local begin
  begin=$(date +%s)
  if $make_cmd --no-print-directory RUN_JOBS=1 "$target" > "$log_dir/$target.log" 2>&1; then
    echo "PASS $(($(date +%s) - begin))" > "$log_dir/$target.status"
  else
    echo "FAIL $(($(date +%s) - begin))" > "$log_dir/$target.status"
  fi
}

# Report one finished target
report() {
  local target=$1
  local outcome seconds
  read -r outcome seconds < "$log_dir/$target.status"
  cat "$log_dir/$target.log"
  result[$target]=$outcome
  if [ "$outcome" = PASS ]; then
    passed=$((passed + 1))
  elif [[ " ${KNOWN_FAILING:-} " == *" $target "* ]]; then
    outcome=KNOWN
    known=$((known + 1))
    known_targets="$known_targets $target"
  else
    failed=$((failed + 1))
    failed_targets="$failed_targets $target"
  fi
  echo "[$label] $outcome $target ($seconds s)"
}

# A target is ready when it has no predecessor in the list, or when that
# predecessor has been reported
ready() {
  local before=${after[$1]}
  [ -z "$before" ] || [ -z "${after[$before]+set}" ] || [ -n "${result[$before]:-}" ]
}

# Start ready targets in list order while a job is free, and report
# targets as they end
running=()
while [ ${#pending[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  still_running=()
  for target in "${running[@]}"; do
    if [ -e "$log_dir/$target.status" ]; then
      report "$target"
    else
      still_running+=("$target")
    fi
  done
  running=("${still_running[@]}")

  waiting=()
  for target in "${pending[@]}"; do
    if [ ${#running[@]} -lt "$jobs" ] && ready "$target"; then
      before=${after[$target]}
      if [ -n "$before" ] && [ -n "${result[$before]:-}" ] && [ "${result[$before]}" != PASS ]; then
        echo "not run, because $before failed" > "$log_dir/$target.log"
        echo "FAIL 0" > "$log_dir/$target.status"
      else
        echo "[$label] RUN  $target"
        run_target "$target" &
      fi
      running+=("$target")
    else
      waiting+=("$target")
    fi
  done
  pending=("${waiting[@]}")

  if [ ${#running[@]} -gt 0 ]; then
    wait -n 2> /dev/null || sleep 1
  elif [ ${#pending[@]} -gt 0 ]; then
    echo "[$label] FAIL the predecessors of ${pending[*]} never ended"
    failed=$((failed + ${#pending[@]}))
    break
  fi
done

# Summarize
if [ $known -ne 0 ]; then
  echo "[$label] known failing:$known_targets"
fi
if [ $failed -ne 0 ]; then
  echo "[$label] failed:$failed_targets"
fi
echo "[$label] $passed passed, $failed failed, $known known failing in $(($(date +%s) - start)) s"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
