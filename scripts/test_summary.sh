#!/usr/bin/env bash
# =============================================================================
# test_summary.sh : collect test results and fail on any failure
# =============================================================================

# Usage: test_summary.sh NAME... (a test without a result file has failed)

set -u

build=${BUILD:-build}
failed=0
declare -A count=([PASS]=0 [FAIL]=0 [XFAIL]=0 [XPASS]=0)

echo "---- test summary ----"
for name in "$@"; do
  result=FAIL
  if [ -f "$build/$name/result" ]; then
    result=$(cat "$build/$name/result")
  fi
  count[$result]=$((count[$result] + 1))
  if [ "$result" != PASS ]; then
    printf '%-6s %s\n' "$result" "$name"
  fi
  if [ "$result" = FAIL ]; then
    failed=1
  fi
done
printf '%d passed, %d failed, %d known failures, %d known failures passing\n' \
  "${count[PASS]}" "${count[FAIL]}" "${count[XFAIL]}" "${count[XPASS]}"

exit "$failed"
