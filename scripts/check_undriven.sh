#!/usr/bin/env bash
# =============================================================================
# check_undriven.sh : list nets that read_slang left undriven
# =============================================================================

# Usage: check_undriven.sh NETLIST.il
# read_slang drives a variable that nothing assigns with a constant x through
# a $buf cell, so Yosys check never sees it. Such bits are listed here and fail
# the run.

set -u

undriven=$(awk '
  $1 == "cell" { buffer = ($2 == "$buf") }
  $1 == "end"  { buffer = 0 }
  buffer && $1 == "connect" && $2 == "\\A" && $3 ~ /^[0-9]+.x+$/ {
    getline target
    sub(/^ *connect \\Y /, "", target)
    print target
  }' "$1")

if [ -n "$undriven" ]; then
  echo "undriven nets in $1:"
  echo "$undriven"
  exit 1
fi
