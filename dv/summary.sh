#!/usr/bin/env bash
# Prints the test summary. Tests listed in dv/known_failures.txt may fail
# without failing the run, and are reported on their own line.
set -u
results=${RESULTS_DIR:-build/results}
known=dv/known_failures.txt
passed=0
failed=0
known_failed=0
known_passed=0
for file in "$results"/*.status; do
  [ -e "$file" ] || continue
  name=$(basename "$file" .status)
  status=$(cut -d' ' -f1 "$file")
  listed=0
  if [ -f "$known" ] && grep -qx "$name" <(sed 's/[[:space:]]*#.*//' "$known"); then
    listed=1
  fi
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    [ $listed = 1 ] && known_passed=$((known_passed + 1)) && echo "listed as failing but passed: $name"
  elif [ $listed = 1 ]; then
    known_failed=$((known_failed + 1))
    echo "known failing (README known issues): $name"
  else
    failed=$((failed + 1))
    echo "FAILED: $name"
  fi
done
total=$((passed + failed + known_failed))
if [ $total = 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed = 0 ]
