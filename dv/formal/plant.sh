#!/usr/bin/env bash
# =============================================================================
# plant.sh : run each proof against its planted faults
# =============================================================================

# Usage: plant.sh [ID...]
# Each row of dv/formal/faults.tsv names a proof, a file and one line of old
# and new text. The fault is applied to a copy of rtl/ and the proof must
# fail on the named assertion. A fault whose old text is not found exactly
# once counts as a failure of this run.

set -u

table=dv/formal/faults.tsv
build=${BUILD:-build}/formal/faults
status=0
mkdir -p "$build"

while IFS=$'\t' read -r id proof file old new expect; do
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  copy=$build/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"
  if ! OLD=$old NEW=$new python3 - "$copy/$file" <<'PY'; then
import os, sys
path = sys.argv[1]
text = open(path).read()
if text.count(os.environ["OLD"]) != 1:
    sys.exit(1)
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"]))
PY
    printf '%-4s %-16s %s\n' "$id" "$expect" "NOT APPLIED (old text not found once)"
    status=1
    continue
  fi
  IFS=: read -r name sby task <<<"$proof"
  line=$(BUILD=$copy dv/formal/prove.sh "$name" "dv/formal/$sby.sby" "$task" "$copy/rtl")
  if [[ $line == FAILED* ]] && [[ $line == *"$expect"* ]]; then
    verdict=CAUGHT
  else
    verdict=MISSED
    status=1
  fi
  printf '%-4s %-16s %-7s %s\n' "$id" "$expect" "$verdict" "$line" | tee -a "$build/results.txt"
done < <(awk -F'\t' '!/^#/ && NF >= 6' "$table")
exit $status
