#!/usr/bin/env bash
# =============================================================================
# run_test.sh : run one test, keep its log, print its result
# =============================================================================

# Usage: run_test.sh NAME COMMAND [ARGS...]
# A test passes when its command exits with 0, prints a line "TEST PASSED" and
# prints no error. A test listed in dv/known_failures.txt that fails is
# reported as XFAIL, one that passes as XPASS, and neither fails the run.

set -u

name=$1
shift
build=${BUILD:-build}
dir=$build/$name
log=$dir/test.log
known=dv/known_failures.txt

mkdir -p "$dir"
rm -f "$dir/result" "$dir/coverage.dat"

# Verilator starts its own make, which must not join this one's jobserver
unset MAKEFLAGS MFLAGS MAKELEVEL

start=$(date +%s)
"$@" >"$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

passed=0
if [ "$status" -eq 0 ] &&
  grep -qx 'TEST PASSED' "$log" &&
  ! grep -qE '^(TEST FAILED|%Error|%Fatal)' "$log"; then
  passed=1
fi

listed=0
if [ -f "$known" ] && grep -qE "^${name}([[:space:]]|$)" "$known"; then
  listed=1
fi

case "$passed$listed" in
  10) result=PASS ;;
  11) result=XPASS ;;
  01) result=XFAIL ;;
  *) result=FAIL ;;
esac

echo "$result" >"$dir/result"
printf '%-6s %-32s %5d s  %s\n' "$result" "$name" "$seconds" "$log"

[ "$result" != FAIL ]
