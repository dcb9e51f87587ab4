#!/usr/bin/env bash
# usage: run_test.sh NAME LOG CMD...
# A test passes when its log holds exactly one PASS line and no FAIL, %Error or assertion line.
# Tests named in dv/known_issues.txt are run and reported but do not fail the suite.
set -u
name=$1
log=$2
shift 2
mkdir -p "$(dirname "$log")"
start=$(date +%s)
timeout "${TEST_TIMEOUT:-900}" "$@" >"$log" 2>&1
status=$?
secs=$(( $(date +%s) - start ))
passes=$(grep -c '^PASS' "$log")
fails=$(grep -cE '^(FAIL|%Error|%Fatal)|Assertion failed|assertion failed' "$log")
known=0
if grep -qE "^${name}([[:space:]]|$)" "$(dirname "$0")/../known_issues.txt" 2>/dev/null; then
  known=1
fi
if [ "$status" -eq 0 ] && [ "$passes" -eq 1 ] && [ "$fails" -eq 0 ]; then
  [ "$known" -eq 1 ] && echo "NOTE  $name passes but is listed as a known issue"
  echo "PASS  $name (${secs}s)"
  exit 0
fi
grep -E '^(FAIL|%Error|%Fatal)|ssertion' "$log" | head -5
if [ "$known" -eq 1 ]; then
  echo "KNOWN $name fails (listed in dv/known_issues.txt, ${secs}s, exit $status)"
  exit 0
fi
echo "FAIL  $name (${secs}s, exit $status, log $log)"
exit 1
