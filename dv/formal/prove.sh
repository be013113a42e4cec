#!/usr/bin/env bash
# =============================================================================
# prove.sh : run one SymbiYosys task and print its result line
# =============================================================================

# Usage: prove.sh NAME SBY TASK [RTL_ROOT]
# @RTL@ in the sby file stands for the RTL folder (rtl/ unless RTL_ROOT is
# given, as for a planted fault), @RTL_FILES@ for its sources as rtl/eu.f
# lists them and @DV@ for dv/formal. The line printed is
# name, engine, PROVED (unbounded), BOUNDED with its depth or, for a cover
# task, COVERED with its depth, and the seconds taken against the limit
# (FORMAL_LIMIT, 1200 s unless set).
# Anything else, including an undecided or unparsed result, is a failure.

set -u

name=$1
sby_file=$2
task=$3
root=$(pwd)
rtl=$(realpath "${4:-rtl}")
out=${BUILD:-build}/formal/$name
limit=${FORMAL_LIMIT:-1200}

for tool in sby yosys yosys-abc yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" >/dev/null; then
    printf '%-8s %-14s %-16s %s\n' ERROR "$name" "-" "missing tool $tool"
    exit 1
  fi
done

# @RTL_FILES@ stands for every source of rtl/eu.f, in its order
rtl_files() {
  local line
  while read -r line; do
    case $line in
      '' | +incdir*) ;;
      '-f '*) rtl_files "$rtl/${line#-f rtl/}" ;;
      *) printf '%s ' "$rtl/${line#rtl/}" ;;
    esac
  done <"$1"
}

rm -rf "$out"
mkdir -p "$out"
sed -e "s#@RTL_FILES@#$(rtl_files "$rtl/eu.f")#g" -e "s#@RTL@#$rtl#g" -e "s#@DV@#$root/dv/formal#g" \
  "$sby_file" >"$out/proof.sby"

start=$(date +%s)
(cd "$out" && timeout "$limit" sby -f proof.sby "$task" >sby.log 2>&1)
rc=$?
seconds=$(($(date +%s) - start))

status=$(awk '{ print $1 }' "$out/proof_$task/status" 2>/dev/null)
mode=$(awk -v t="$task" '
  /^\[/ { section = $0; next }
  section == "[options]" && $1 ~ /^mode$|^[a-z_]+:$/ {
    if ($1 == "mode") { print $2 } else if ($1 == t ":" && $2 == "mode") { print $3 }
  }' "$out/proof.sby" | tail -1)
depth=$(awk -v t="$task" '
  /^\[/ { section = $0; next }
  section == "[options]" {
    if ($1 == "depth") { print $2 } else if ($1 == t ":" && $2 == "depth") { print $3 }
  }' "$out/proof.sby" | tail -1)
# the engine that decided, else the first one named in the sby file
case "$status" in
  PASS) decided='[Pp][Aa][Ss][Ss]\( for [a-z]*\)*' ;;
  FAIL) decided='FAIL\( for basecase\)*' ;;
  *) decided='.*' ;;
esac
engine=$(sed -n "s/.*summary: engine_[0-9]* (\(.*\)) returned $decided\$/\1/p" "$out/sby.log" | head -1)
if [ -z "$engine" ]; then
  engine=$(awk -v t="$task" '
    /^\[/ { section = $0; next }
    section == "[engines]" && NF > 0 {
      if ($1 == t ":") { $1 = ""; print; exit } else if ($1 !~ /:$/) { print; exit }
    }' "$out/proof.sby" | sed 's/^ *//')
fi
failed=$(sed -n 's/.*summary: *failed assertion \([^ ]*\).*/\1/p' "$out/sby.log" | sort -u | head -3 |
  tr '\n' ' ')

case "$status:$mode" in
  PASS:prove) result=PROVED depth=unbounded ;;
  PASS:bmc) result=BOUNDED depth="depth ${depth:-?}" ;;
  PASS:cover) result=COVERED depth="depth ${depth:-?}" ;;
  FAIL:*) result=FAILED depth="$failed" ;;
  *) result=ERROR depth="status ${status:-none}, see $out/sby.log" ;;
esac
if [ "$rc" -eq 124 ]; then
  result=ERROR depth="limit reached, see $out/sby.log"
fi
if { [ "$result" = BOUNDED ] || [ "$result" = COVERED ]; } && [ "$depth" = "depth ?" ]; then
  result=ERROR depth="no depth in $sby_file"
fi

printf '%-8s %-14s %-16s %-22s %5d s of %d s\n' "$result" "$name" "${engine:-none}" "$depth" \
  "$seconds" "$limit" | tee "$out/result"
[ "$result" = PROVED ] || [ "$result" = BOUNDED ] || [ "$result" = COVERED ]
