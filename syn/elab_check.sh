#!/usr/bin/env bash
# Yosys elaboration log check
#
# Usage: elab_check.sh LOG BUILD
# Prints one result line for the build and fails on any latch, logic loop,
# undriven or multiply driven net, output reached from an input through logic
# alone, or on a log that did not run to the end.

set -u

log_file=$1
build=$2

if [ ! -s "$log_file" ]; then
  echo "elab $build: FAIL (no Yosys log at $log_file)"
  exit 1
fi

# Count each kind of finding
latches=$(awk '/TKN_ELAB_LATCHES_BEGIN/ {inside = 1; next}
               /TKN_ELAB_LATCHES_END/ {inside = 0}
               inside && NF > 0 {count++}
               END {print count + 0}' "$log_file")
loops=$(grep -c 'found logic loop' "$log_file")
sccs=$(sed -n 's/^Found \([0-9][0-9]*\) SCCs\.$/\1/p' "$log_file" | tail -n 1)
undriven=$(grep -c 'is used but has no driver' "$log_file")
multiple=$(grep -c 'multiple conflicting drivers' "$log_file")
port_paths=$(awk '/TKN_ELAB_PORT_PATHS_BEGIN/ {inside = 1; next}
                  /TKN_ELAB_PORT_PATHS_END/ {inside = 0}
                  inside && NF > 0 {count++}
                  END {print count + 0}' "$log_file")
problems=$(sed -n 's/^Found and reported \([0-9][0-9]*\) problems\.$/\1/p' "$log_file" | tail -n 1)

status=PASS
reason=""

# Make sure every check ran
if ! grep -q 'TKN_ELAB_LATCHES_END' "$log_file" || ! grep -q 'TKN_ELAB_PORT_SOURCES_END' "$log_file" \
  || [ -z "$sccs" ] || [ -z "$problems" ]; then
  status=FAIL
  reason=" (a check did not run)"
fi
if ! grep -q '^End of script\.' "$log_file"; then
  status=FAIL
  reason=" (Yosys did not finish)"
fi

# Fail on any finding
sccs=${sccs:-0}
problems=${problems:-0}
if [ "$latches" -ne 0 ] || [ "$loops" -ne 0 ] || [ "$sccs" -ne 0 ] \
  || [ "$undriven" -ne 0 ] || [ "$multiple" -ne 0 ] || [ "$problems" -ne 0 ] \
  || [ "$port_paths" -ne 0 ]; then
  status=FAIL
fi

echo "elab $build: latches $latches, loops $((loops > sccs ? loops : sccs)), undriven $undriven, multiply driven $multiple, check problems $problems, input-to-output logic paths $port_paths: $status$reason"

if [ "$status" != PASS ]; then
  awk '/TKN_ELAB_LATCHES_BEGIN/ {inside = 1; next}
       /TKN_ELAB_LATCHES_END/ {inside = 0}
       inside && NF > 0 {print "  latch: " $0}' "$log_file"
  awk '/TKN_ELAB_PORT_PATHS_BEGIN/ {inside = 1; next}
       /TKN_ELAB_PORT_PATHS_END/ {inside = 0}
       inside && NF > 0 {print "  output reached through logic: " $0}' "$log_file"
  awk '/TKN_ELAB_PORT_SOURCES_BEGIN/ {inside = 1; next}
       /TKN_ELAB_PORT_SOURCES_END/ {inside = 0}
       inside && NF > 0 {print "  from input: " $0}' "$log_file"
  grep -E -A8 'found logic loop|is used but has no driver|multiple conflicting drivers|^ERROR' "$log_file" | sed 's/^/  /' | head -n 60
  exit 1
fi
exit 0
