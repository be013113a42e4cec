#!/usr/bin/env bash
# =============================================================================
# run_mutant.sh : run one mutant, a baseline, or the summary
# =============================================================================

# Usage: run_mutant.sh ID | --apply ID | --baseline TEST | --summary
# The mutant is applied to a copy of rtl/ in build/mutants/ID/tree, which links
# every other top-level folder back to the repository, and its test is run
# there through the ordinary make target. Build and run each have a wall-clock
# limit; hitting one is a TIMEOUT, never a kill.

set -u

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
work=${BUILD:-build}/mutants
build_limit=${MUTANT_BUILD_LIMIT:-900}
run_limit=${MUTANT_RUN_LIMIT:-300}
root=$(pwd)

field() {
  awk -F'\t' -v id="$1" -v column="$2" '!/^#/ && $1 == id { print $column }' "$table"
}

# =============================================================================
# Summary
# =============================================================================

if [ "$1" = --summary ]; then
  results=$work/results.tsv
  failed=0
  waived=0
  printf 'id\tresult\ttest\tfile\tline\tclass\toperator\tnote\n' >"$results"
  for test in $(awk -F'\t' '!/^#/ && $1 != "id" { print $7 }' "$table" | sort -u); do
    if [ "$(cat "$work/base-$test/result" 2>/dev/null)" != PASS ]; then
      echo "BASELINE-FAIL $test: the unmutated copy fails, so its mutants prove nothing"
      failed=1
    fi
  done
  for id in $(awk -F'\t' '!/^#/ && $1 != "id" { print $1 }' "$table"); do
    result=$(cat "$work/$id/result" 2>/dev/null || echo NOT-RUN)
    test=$(field "$id" 7)
    note=""
    if [ "$(cat "$work/base-$test/result" 2>/dev/null)" != PASS ]; then
      note="baseline of $test did not pass"
      failed=1
    fi
    waiver=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id { print $2 }' "$waivers" 2>/dev/null)
    proof=$(cat "$work/$id-proof/result" 2>/dev/null || echo NOT-RUN)
    case "$result:$waiver" in
      KILLED:*) ;;
      SURVIVED:waived)
        note="waived"
        waived=$((waived + 1))
        ;;
      SURVIVED:equivalent)
        note="equivalent, proof $proof"
        [ "$proof" = PASS ] || failed=1
        ;;
      *) failed=1 ;;
    esac
    line=$(cat "$work/$id/line" 2>/dev/null || field "$id" 4)
    printf '%-4s %-12s %-9s %s:%s %s\n' "$id" "$result" "$test" "$(field "$id" 3)" \
      "$line" "$note"
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$result" "$test" "$(field "$id" 3)" \
      "$(field "$id" 4)" "$(field "$id" 5)" "$(field "$id" 6)" "$note" >>"$results"
  done
  if [ "$waived" -gt 2 ]; then
    echo "$waived mutants waived, at most 2 are allowed"
    failed=1
  fi
  rows=$(awk -F'\t' '!/^#/ && $1 != "id"' "$table" | wc -l)
  control=$(awk -F'\t' '!/^#/ && $1 != "id" && $5 == "control"' "$table" | wc -l)
  echo "$rows mutants in the table, $control in control logic"
  # The shares of draw.py set the size of the table
  need=$(python3 -c 'import runpy; print(sum(runpy.run_path("dv/mutants/draw.py", run_name="draw")["SHARE"].values()))')
  if [ -z "$need" ] || [ "$rows" -lt "$need" ] || [ "$control" -lt $((need / 2)) ]; then
    echo "the table needs ${need:-?} mutants, $((${need:-0} / 2)) in control logic: draw more with draw.py --append"
    failed=1
  fi
  cpu=$(cat "$work"/*/cpu 2>/dev/null | awk '{ total += $1 } END { print total + 0 }')
  echo "$cpu CPU seconds in builds, runs and proofs, $((cpu / 120)) minutes on 2 cores"
  echo "results in $results"
  exit "$failed"
fi

# =============================================================================
# Copy and fault
# =============================================================================

apply_only=0
if [ "$1" = --apply ]; then
  apply_only=1
  shift
fi

if [ "$1" = --baseline ]; then
  test=$2
  id=base-$test
else
  id=$1
  test=$(field "$id" 7)
  [ -n "$test" ] || { echo "$id is not in $table"; exit 1; }
fi

out=${MUTANT_OUT:-$work/$id}
rm -rf "$out"
mkdir -p "$out/tree"
cp -r rtl "$out/tree/rtl"
for entry in *; do
  [ "$entry" = rtl ] || [ "$entry" = build ] || ln -s "$root/$entry" "$out/tree/$entry"
done

finish() {
  echo "$1" >"$out/result"
  printf '%-13s %-13s %s\n' "$1" "$id" "$test"
  exit 0
}

if [ "$id" != "base-$test" ]; then
  python3 - "$out/tree" "$(field "$id" 3)" "$(field "$id" 4)" "$(field "$id" 8)" \
    "$(field "$id" 9)" "$out/line" <<'EOF' || finish LINE-GONE
import os
import sys

tree, path, number, old, new, found = sys.argv[1:]
lines = open(f"{tree}/{path}").read().split("\n") if os.path.exists(f"{tree}/{path}") else []
index = int(number) - 1

# The line is found by its text, spaces collapsed, at the copy nearest the
# drawn number, so edits above it or a realignment do not lose it. Text that
# is gone, or two copies at the same distance, count as gone.
def text(line):
    return " ".join(line.split())

copies = sorted((abs(i - index), i) for i, line in enumerate(lines) if text(line) == text(old))
if not copies or (len(copies) > 1 and copies[0][0] == copies[1][0]):
    sys.exit(1)
index = copies[0][1]
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(f"{tree}/{path}", "w").write("\n".join(lines))
open(found, "w").write(f"{index + 1}\n")
EOF
  path=$(field "$id" 3)
  diff -u "$path" "$out/tree/$path" >"$out/mutant.diff"
fi
[ "$apply_only" -eq 1 ] && exit 0

# =============================================================================
# Build and run
# =============================================================================

# -Wno-fatal keeps a lint warning caused by the fault, such as an input left
# unused, from stopping the build. The simulation flags are unchanged. The
# build has no coverage and one compile job, so make -j runs a mutant a core.
# The C++ is compiled at -O1, which builds in about half the time of -O2 and
# runs these tests as fast. Through the shared compiler cache a mutant
# recompiles only the generated files that its fault changed.
case "$test" in
  top_*) binary=$out/tree/out/verif/obj/Vtb_top ;;
  *) binary=$out/tree/out/$test/obj/sim ;;
esac
log=$out/tree/out/$test/test.log
failure='^(TEST FAILED|%Error|%Fatal)'

# The test stops at its first failed check, which decides the outcome as the
# whole run would. Only the simulation is ended, so its parents reap it and
# count its CPU time. stdbuf makes the test's output line-buffered, so the
# check is in the log as soon as it is printed.
setsid stdbuf -oL make -C "$out/tree" --no-print-directory BUILD=out VERIF_DIR=out/verif \
  COVERAGE=0 TB_BUILD_JOBS=1 TB_OPT=-O1 VERILATOR="verilator -Wno-fatal" "$test" \
  >"$out/make.log" 2>&1 &
pid=$!
start=$SECONDS
run_start=""
timed_out=0
while kill -0 "$pid" 2>/dev/null; do
  sleep 2
  if [ -z "$run_start" ] && [ -x "$binary" ]; then
    run_start=$SECONDS
  fi
  if [ -n "$run_start" ] && grep -qE "$failure" "$log" 2>/dev/null; then
    ps -o pid= -o args= --sid "$pid" | awk -v binary="${binary#"$out/tree/"}" '$2 == binary { print $1 }' |
      xargs -r kill -TERM 2>/dev/null
  fi
  if [ $((SECONDS - start)) -gt "$build_limit" ] ||
    { [ -n "$run_start" ] && [ $((SECONDS - run_start)) -gt "$run_limit" ]; }; then
    timed_out=1
    kill -TERM -- "-$pid" 2>/dev/null
    sleep 2
    kill -KILL -- "-$pid" 2>/dev/null
    break
  fi
done
wait "$pid"
status=$?

# CPU seconds of the build and run, for the time budget of make mutants
times >"$out/times"
awk 'NR == 2 { gsub(/[ms]/, " "); print int($1 * 60 + $2 + $3 * 60 + $4 + 0.5) }' "$out/times" >"$out/cpu"

# =============================================================================
# Outcome
# =============================================================================

if [ "$timed_out" -eq 1 ]; then
  finish TIMEOUT
elif [ ! -x "$binary" ]; then
  finish BUILD-ERROR
elif [ "$status" -eq 0 ] && grep -qx 'TEST PASSED' "$log" &&
  ! grep -qE "$failure" "$log"; then
  [ "$id" = "base-$test" ] && finish PASS
  finish SURVIVED
elif grep -qE "$failure" "$log"; then
  [ "$id" = "base-$test" ] && finish FAIL
  finish KILLED
else
  finish CRASH
fi
