#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys proof under formal/
# =============================================================================
# usage: formal.sh BUILD_DIR
# Proofs run in parallel, up to FORMAL_JOBS (default nproc) at once, each
# from its own folder and under a limit of FORMAL_TIMEOUT seconds. Only a
# PASS from sby counts; a failure, error, missing status or time-out fails
# the target. The limit allows for the slowest proof, datapath, which took
# 592 s in one run on a heavily loaded machine.
set -u
out=$1
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-1800}
export TMPDIR=/tmp
mkdir -p "$out"
out=$(cd "$out" && pwd)

# The longest proofs start first, so that they do not finish alone at the end
slow_first="datapath rush_arb_budget dvfs_rail_soc pkg_seq_entry"
all=$(ls formal/*/*.sby 2>/dev/null)
proofs=$(for name in $slow_first; do echo "$all" | grep "/$name.sby$"; done
  echo "$all" | grep -vE "/($(echo $slow_first | tr ' ' '|')).sby$")
[ -n "$proofs" ] || { echo "formal: no proofs found"; echo "formal: 0 passed, 1 failed"; exit 1; }

run_one() {
  local sby=$1 out=$2 limit=$3
  local name start status
  name=$(basename "$sby" .sby)
  start=$(date +%s)
  (cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$out/$name" "$(basename "$sby")") \
    >"$out/$name.log" 2>&1
  status=$(cat "$out/$name/status" 2>/dev/null | awk '{print $1}')
  [ -n "$status" ] || status="NO_STATUS"
  grep -q "Keyboard interrupt or external termination" "$out/$name.log" && status="TIMEOUT"
  echo "$name $status $(($(date +%s) - start))s"
  [ "$status" = PASS ] || grep -o "failed assertion .*" "$out/$name.log" | sed 's/^/  /'
}
export -f run_one

printf '%s\n' $proofs | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out" "$limit" \
  | tee "$out/results.txt"

passed=$(awk '$2 == "PASS"' "$out/results.txt" | wc -l)
total=$(printf '%s\n' $proofs | wc -l)
failed=$((total - passed))
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
