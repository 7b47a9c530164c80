#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run every unit and top-level test in both simulators
# =============================================================================
# usage: run_tests.sh BUILD_DIR [TEST_LIST]
# With TEST_LIST only the top-level tests it names run, and no unit tests.
# A test in a list runs in both simulators, or only in the one named after
# it on its line. TEST_SIMS picks the simulators (default both). Tests named
# in dv/known_failures.txt still run; their failure is reported but does not
# fail the suite, and a listed test that passes is reported too. Verilator
# builds carry coverage unless SIM_COVERAGE=0, so make coverage can merge
# the data of this run. Each job's wall and CPU seconds go to
# BUILD_DIR/times.txt. SIM_BUILD_JOBS sets the C++ jobs of the top-level
# builds (default one per core, at most four, since a compile job of tb_top
# can take 4 GB).
set -u
out=$1
list=${2:-dv/top/tests.list}
sims=${TEST_SIMS:-verilator icarus}
rm -rf "$out"
mkdir -p "$out/jobs"
slots=$(nproc)
known=dv/known_failures.txt
export SIM_COVERAGE=${SIM_COVERAGE:-1}

# Every entry of the known failures must be top/TEST, unit/UNIT or
# cover/LABEL followed by its reason, or it could match nothing
bad_known=$(grep -vE '^\s*(#|$)' "$known" | grep -vE '^(top|unit|cover)/[A-Za-z0-9_]+[[:space:]]+[^[:space:]]')
[ -z "$bad_known" ] || { echo "$known: not an entry of the form id reason: $bad_known"; exit 1; }

# Top-level tests that run more rounds or offsets in Verilator, started first
slow_first="lat_decision_commit rand_pred1 rand_pred2 rand_mix1 rand_mix2 rand_mix3 rand_s1 rand_s2 rand_s3 rand_s4
pkg_wake_race pkg_apb_stop cap_step cap_step_reset_limit cap_relock_traffic est_energy dvfs_interleave lat_decision_est"

# -----------------------------------------------------------------------------
# Job lists
# -----------------------------------------------------------------------------
# Top-level tests share one build per simulator, which must hold the shipped
# file list
for f in $(cat rtl/pnc.f); do
  grep -qx "$f" dv/top/files.f || { echo "dv/top/files.f lacks $f"; exit 1; }
done
entries=$(grep -v '^\s*#' "$list" 2>/dev/null | grep -v '^\s*$')
bad_entry=$(echo "$entries" | awk 'NF > 2 || (NF == 2 && $2 != "icarus" && $2 != "verilator")')
[ -z "$bad_entry" ] || { echo "$list: not a test and simulator: $bad_entry"; exit 1; }
top_tests=$(echo "$entries" | awk '{ print $1 }')
top_ordered=$(for t in $slow_first; do echo "$top_tests" | grep -x "$t"; done
  echo "$top_tests" | grep -vxF -f <(printf '%s\n' $slow_first))

# Tests of the list that run in one simulator, in the order above
sim_tests() {
  local t
  for t in $top_ordered; do
    echo "$entries" | awk -v t="$t" -v s="$1" '$1 == t && (NF == 1 || $2 == s) { print $1 }'
  done
}

# Jobs that can start at once: unit tests, Verilator builds first, and the
# Icarus top-level tests
ready=()
for sim in $sims; do
  [ $# -ge 2 ] && break
  for dir in dv/unit/*/; do
    [ -f "$dir/files.f" ] || continue
    unit=$(basename "$dir")
    ready+=("unit/$unit $sim $dir/files.f tb_$unit $out/unit-$unit-$sim")
  done
done
if [[ " $sims " == *" icarus "* ]]; then
  for t in $(sim_tests icarus); do
    ready+=("top/$t icarus dv/top/files.f tb_top $out/top-icarus +TEST=$t")
  done
fi

# Jobs that wait for the Verilator build of tb_top
after_build=()
if [[ " $sims " == *" verilator "* ]]; then
  for t in $(sim_tests verilator); do
    after_build+=("top/$t verilator dv/top/files.f tb_top $out/top-verilator +TEST=$t")
  done
fi

# -----------------------------------------------------------------------------
# Top-level builds
# -----------------------------------------------------------------------------
# The Verilator build is the longest job, so it starts first, uses every core
# for its C++ compile, and the other jobs run beside it at a lower priority.
build_top() {
  local sim=$1
  SIM_BUILD_ONLY=1 SIM_JOBS=${SIM_BUILD_JOBS:-$((slots < 4 ? slots : 4))} scripts/sim.sh "$sim" dv/top/files.f tb_top "$out/top-$sim" \
    >"$out/top-$sim.build" 2>&1
  if grep -q "^BUILT " "$out/top-$sim.build"; then
    touch "$out/top-$sim/.built"
  else
    tail -30 "$out/top-$sim.build"
  fi
  touch "$out/top-$sim.done"
}

touch "$out/top-verilator.done"
for sim in $sims; do
  [ -n "$(sim_tests "$sim")" ] || continue
  [ "$sim" = verilator ] && rm "$out/top-verilator.done"
  TIMEFORMAT="build/tb_top $sim %R %U %S"
  { time build_top "$sim"; } 2>"$out/jobs/build-$sim.time" &
done
if [[ " $sims " == *" icarus "* ]] && [ -n "$(sim_tests icarus)" ]; then
  while [ ! -f "$out/top-icarus.done" ]; do sleep 1; done
fi

# -----------------------------------------------------------------------------
# Job pool
# -----------------------------------------------------------------------------
run_one() {
  local id=$1 sim=$2 filelist=$3 top=$4 build=$5
  shift 5
  if [ "${id%%/*}" = top ]; then
    [ -f "$build/.built" ] || { echo "FAIL $id ($sim): top-level build failed"; return 1; }
    SIM_REUSE=1 SIM_LOG="${id#top/}.log" scripts/sim.sh "$sim" "$filelist" "$top" "$build" "$@"
  else
    scripts/sim.sh "$sim" "$filelist" "$top" "$build" "$@"
  fi
}
export -f run_one

start_job() {
  local number=$1 niceness=$2
  shift 2
  local id=$1 sim=$2 file="$out/jobs/$number"
  (
    TIMEFORMAT="$id $sim %R %U %S"
    { time nice -n "$niceness" bash -c 'run_one "$@"' run_one "$@" >"$file.out" 2>&1; } 2>"$file.time"
    rc=$?
    sed "s|^|[$id $sim] |" "$file.out"
    echo "STATUS $id $sim $rc"
  ) >"$file.log" &
}

count=0
while [ ${#ready[@]} -gt 0 ] || [ ${#after_build[@]} -gt 0 ]; do
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do
    wait -n
  done
  if [ -f "$out/top-verilator.done" ] && [ ${#after_build[@]} -gt 0 ]; then
    start_job "$count" 0 ${after_build[0]}
    after_build=("${after_build[@]:1}")
  elif [ ${#ready[@]} -gt 0 ]; then
    if [ -f "$out/top-verilator.done" ]; then niceness=0; else niceness=10; fi
    start_job "$count" "$niceness" ${ready[0]}
    ready=("${ready[@]:1}")
  else
    wait -n
    continue
  fi
  count=$((count + 1))
done
wait

cat "$out"/jobs/*.log >"$out/results.txt"
cat "$out"/jobs/*.time | sort -k3 -rn >"$out/times.txt"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
pass=0 fail=0 known_fail=0
while read -r _ id sim rc; do
  if grep -qE "^$id( |$)" "$known" 2>/dev/null; then
    if [ "$rc" -eq 0 ]; then
      echo "known failure now passes: $id ($sim)"; pass=$((pass + 1))
    else
      echo "known failure: $id ($sim)"; known_fail=$((known_fail + 1))
    fi
  elif [ "$rc" -eq 0 ]; then
    pass=$((pass + 1))
  else
    grep -F "[$id $sim]" "$out/results.txt"
    fail=$((fail + 1))
  fi
done < <(grep '^STATUS ' "$out/results.txt")

grep -h '^MEASURE ' "$out"/top-*/*.log "$out"/unit-*/run.log 2>/dev/null | sort -u >"$out/measures.txt"
echo "longest jobs (wall, user and system seconds):"
head -8 "$out/times.txt"
echo "known failures that ran and failed as listed in $known: $known_fail"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ $((pass + known_fail)) -gt 0 ]
