#!/usr/bin/env bash
# Runs one test command, keeps its log and records PASS or FAIL for the summary.
set -u
name=$1
shift
results=${RESULTS_DIR:-build/results}
mkdir -p "$results"
log="$results/$name.log"
start=$(date +%s)
if timeout "${TEST_TIMEOUT:-900}" "$@" >"$log" 2>&1; then
  status=PASS
else
  status=FAIL
fi
echo "$status $(( $(date +%s) - start ))s" >"$results/$name.status"
printf '%-28s %s\n' "$name" "$status"
[ "$status" = PASS ] || tail -n 15 "$log" | sed 's/^/    /'
exit 0
