#!/usr/bin/env bash
# =============================================================================
# run_quality.sh : decision-quality runs and their summary table
# =============================================================================
# usage: run_quality.sh BUILD_DIR [CLK_PER_TICK [PREFIX]]
# Builds tb_quality once in Verilator, replays every trace family in table
# and fixed-delay mode in parallel, with retention disabled and enabled,
# prints the MEASURE lines and a summary table per setting. Fails when a run
# cannot build, run or report; a missed target is printed in the table and
# does not fail the run. The defaults are 120 control cycles per tick and a
# 40,000-tick prefix; a prefix of 0 replays the whole trace. QUAL_FAMILIES,
# QUAL_MODES and QUAL_RET (0 disabled, 1 enabled; space-separated lists)
# run only those, and QUAL_JOBS caps the parallel runs.
set -u
out=${1:-build/qual}
clk_per_tick=${2:-120}
prefix=${3:-40000}
cases=dv/tests/cases
families=${QUAL_FAMILIES:-"bimodal bursty uniform timer"}
modes=${QUAL_MODES:-"table fixed"}
rets=${QUAL_RET:-"0 1"}

# Prefix of each trace in ticks, 0 for the whole trace
declare -A cut=([bimodal]=$prefix [bursty]=$prefix [uniform]=$prefix [timer]=$prefix)

mkdir -p "$out"
SIM_BUILD_ONLY=1 scripts/sim.sh verilator dv/quality/files.f tb_quality "$out" || exit 1

list="$out/runs.txt"
: >"$list"
for r in $rets; do
  for f in $families; do
    for m in $modes; do
      echo "$f $m ${cut[$f]} $r" >>"$list"
    done
  done
done

# sim.sh is read into memory once, so that an edit to it during the runs,
# which last minutes, cannot change the script under a running shell.
sim_script=$(cat scripts/sim.sh)
export sim_script

# Runs with retention log to FAMILY-MODE-ret.log
log_name() {
  if [ "$3" = 1 ]; then echo "$1-$2-ret.log"; else echo "$1-$2.log"; fi
}
export -f log_name

run_one() {
  family=$1 mode=$2 prefix=$3 ret=$4 out=$5 cases=$6 clk=$7
  SIM_REUSE=1 SIM_LOG="$(log_name "$family" "$mode" "$ret")" bash -c "$sim_script" scripts/sim.sh \
    verilator dv/quality/files.f tb_quality "$out" +TRACE="$cases/trace_$family.txt" \
    +FAMILY="$family" +MODE="$mode" +CUT="$prefix" +CLK_PER_TICK="$clk" +RET="$ret"
}
export -f run_one

rc=0
xargs -P "${QUAL_JOBS:-$(nproc)}" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3" '"$out $cases $clk_per_tick" \
  <"$list" >"$out/status.txt" 2>&1 || rc=1
cat "$out/status.txt"

# MEASURE lines of every run, then one table per setting
for r in $rets; do
  for f in $families; do
    for m in $modes; do
      log="$out/$(log_name "$f" "$m" "$r")"
      grep -E '^(NOTE|MEASURE) ' "$log" 2>/dev/null || { echo "no log for $f $m ret $r"; rc=1; }
    done
  done
done > "$out/measures.txt"
cat "$out/measures.txt"

for r in $rets; do
  if [ "$r" = 1 ]; then name=quality_ret; title="retention enabled"; else name=quality; title="retention disabled"; fi
  awk -v families="$families" -v name="$name" -v title="$title" '
  $1 == "MEASURE" && $2 == name { energy[$3, $4] = $5 }
  $1 == "MEASURE" && $2 == name "_idle" { idle[$3, $4] = $5 }
  END {
    n = split(families, fam, " ")
    printf "\nDecision quality, %s, energy in eu (target: within 10%% of the oracle, no worse than fixed delay)\n", title
    printf "%-8s %14s %14s %14s %8s %8s %-8s %-8s\n", "family", "table", "fixed", "oracle",
           "table/or", "fixed/or", "10%", "vs fixed"
    bad = 0
    for (i = 1; i <= n; i++) {
      f = fam[i]
      if (!((f, "table") in energy) || !((f, "fixed") in energy) || !((f, "oracle") in energy)) {
        printf "%-8s not measured\n", f
        bad = 1
        continue
      }
      t = energy[f, "table"]; x = energy[f, "fixed"]; o = energy[f, "oracle"]
      printf "%-8s %14d %14d %14d %8.4f %8.4f %-8s %-8s\n", f, t, x, o, t / o, x / o,
             (t <= 1.10 * o) ? "met" : "MISSED", (t <= x) ? "met" : "MISSED"
    }
    printf "\nIdle energy (total less busy time at running power), eu\n"
    printf "%-8s %14s %14s %14s %8s %8s\n", "family", "table", "fixed", "oracle", "table/or",
           "fixed/or"
    for (i = 1; i <= n; i++) {
      f = fam[i]
      if (!((f, "table") in idle) || !((f, "fixed") in idle) || !((f, "oracle") in idle)) continue
      t = idle[f, "table"]; x = idle[f, "fixed"]; o = idle[f, "oracle"]
      printf "%-8s %14d %14d %14d %8.4f %8.4f\n", f, t, x, o, t / o, x / o
    }
    exit bad
  }' "$out/measures.txt" || rc=1
done

exit $rc
