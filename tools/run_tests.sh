#!/usr/bin/env bash
# Make target runner
#
# Usage: run_tests.sh LABEL TARGET[@AFTER...]...
# Runs the targets in sub-makes, RUN_JOBS at a time (default 1), keeps going
# past failures and prints each target's output with one result line as it
# ends. A target written TARGET@AFTER starts once AFTER has ended, and fails
# without running when AFTER failed; TARGET@A@B waits for both A and B. A failing target named in KNOWN_FAILING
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
cpu_total=0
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
    after[$target]=${after[$target]//@/ }
  fi
  pending+=("$target")
  rm -f "$log_dir/$target.status"
done

# Run one target into its log and leave its status beside it. Lists inside
# the target run one at a time, as the targets here already fill the cores.
run_target() {
  local target=$1
  local begin outcome
  begin=$(date +%s)
  if $make_cmd --no-print-directory RUN_JOBS=1 "$target" > "$log_dir/$target.log" 2>&1; then
    outcome=PASS
  else
    outcome=FAIL
  fi
  times > "$log_dir/$target.times"
  echo "$outcome $(($(date +%s) - begin)) $(cpu_seconds "$log_dir/$target.times")" > "$log_dir/$target.status"
}

# User and system seconds of the finished children, from the second line of
# the times builtin. The builtin runs in the target's own shell, since a
# subshell would start its counts from zero.
cpu_seconds() {
  awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d\n", total + 0.5 }' "$1"
}

# Report one finished target
report() {
  local target=$1
  local outcome seconds cpu
  read -r outcome seconds cpu < "$log_dir/$target.status"
  cpu_total=$((cpu_total + ${cpu:-0}))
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
  echo "[$label] $outcome $target ($seconds s, ${cpu:-0} CPU s)"
}

# A target is ready when each of its predecessors is missing from the list
# or has been reported
ready() {
  local before
  for before in ${after[$1]}; do
    if [ -n "${after[$before]+set}" ] && [ -z "${result[$before]:-}" ]; then
      return 1
    fi
  done
}

# The first predecessor that was reported and did not pass
failed_before() {
  local before
  for before in ${after[$1]}; do
    if [ -n "${result[$before]:-}" ] && [ "${result[$before]}" != PASS ]; then
      echo "$before"
      return
    fi
  done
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
      before=$(failed_before "$target")
      if [ -n "$before" ]; then
        echo "not run, because $before failed" > "$log_dir/$target.log"
        echo "FAIL 0 0" > "$log_dir/$target.status"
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
echo "[$label] $passed passed, $failed failed, $known known failing in $(($(date +%s) - start)) s, $cpu_total CPU s"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
