#!/usr/bin/env bash
# =============================================================================
# prove.sh : equivalence proof of one surviving mutant
# =============================================================================

# Usage: prove.sh ID
# dv/mutants/equiv/ID.sby proves a miter of the original and the mutated
# module, ID.eqy runs eqy and ID.ys the Yosys equiv passes, with gold from rtl/
# and gate from the mutated copy. ID.net is a Yosys script run once on each
# tree that writes its netlist to @NET@, and it passes when both netlists are
# the same file, byte for byte. Where a mutant has more than one of these
# files, the proof passes only when each of them passes. @ROOT@ stands for the repository and @GATE@
# for the copy. A proof that runs past its wall-clock limit is an ERROR.

set -u

id=$1
root=$(pwd)
limit=${MUTANT_PROOF_LIMIT:-1200}
out=${BUILD:-build}/mutants/$id-proof
gate=$root/$out/tree

MUTANT_OUT=$out dv/mutants/run_mutant.sh --apply "$id" >/dev/null
if [ -f "$out/result" ]; then
  echo "PROOF-$(cat "$out/result") $id"
  exit 0
fi

# Gold and gate modules side by side, renamed
path=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id { print $3 }' dv/mutants/mutants.tsv)
module=$(basename "$path" .sv)
sed "s/^module $module\b/module ${module}_gold/" "$path" >"$out/gold.sv"
sed "s/^module $module\b/module ${module}_gate/" "$gate/$path" >"$out/gate.sv"

for kind in sby eqy ys net; do
  config=dv/mutants/equiv/$id.$kind
  [ -f "$config" ] || continue
  cp "dv/mutants/equiv/$id.sv" "$out/miter.sv" 2>/dev/null
  sed -e "s#@ROOT@#$root#g" -e "s#@GATE@#$gate#g" "$config" >"$out/$id.$kind"
  status=ERROR
  case $kind in
    sby)
      (cd "$out" && timeout "$limit" sby -f "$id.sby" >sby.log 2>&1)
      status=$(awk '{ print $1 }' "$out/$id/status" 2>/dev/null)
      ;;
    eqy)
      (cd "$out" && timeout "$limit" eqy -f "$id.eqy" >eqy.log 2>&1) && status=PASS
      ;;
    ys)
      (cd "$out" && timeout "$limit" yosys -q -l yosys.log -s "$id.ys" >/dev/null 2>&1) && status=PASS
      ;;
    net)
      for side in gold gate; do
        tree=$root
        [ "$side" = gate ] && tree=$gate
        sed -e "s#@ROOT@#$tree#g" -e "s#@NET@#$root/$out/$side.il#g" "$config" >"$out/$side.ys"
        (cd "$out" && timeout "$limit" yosys -q -l "$side.log" -s "$side.ys" >/dev/null 2>&1) &
      done
      wait
      if [ -s "$out/gold.il" ] && [ -s "$out/gate.il" ]; then
        status=FAIL
        cmp -s "$out/gold.il" "$out/gate.il" && status=PASS
      fi
      ;;
  esac
  # Every kind present must pass, so the first that does not is kept
  if [ ! -f "$out/result" ] || [ "$(cat "$out/result")" = PASS ]; then
    echo "${status:-ERROR}" >"$out/result"
  fi
done
[ -f "$out/result" ] || echo NO-PROOF >"$out/result"

# CPU seconds of the proof, counted in the summary with the builds and runs
times >"$out/times"
awk 'NR == 2 { gsub(/[ms]/, " "); print int($1 * 60 + $2 + $3 * 60 + $4 + 0.5) }' "$out/times" >"$out/cpu"

echo "PROOF-$(cat "$out/result") $id"
