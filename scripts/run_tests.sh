#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run every unit and top-level test in both simulators
# =============================================================================
# usage: run_tests.sh BUILD_DIR
# Tests named in dv/known_failures.txt still run; their failure is reported
# but does not fail the suite, and a listed test that passes is reported too.
set -u
out=$1
rm -rf "$out"
mkdir -p "$out"
jobs=$(nproc)
known=dv/known_failures.txt
list="$out/jobs.txt"
: >"$list"

for sim in icarus verilator; do
  for dir in dv/unit/*/; do
    [ -f "$dir/files.f" ] || continue
    unit=$(basename "$dir")
    echo "unit/$unit $sim $dir/files.f tb_$unit $out/unit-$unit-$sim" >>"$list"
  done
done

# Top-level tests share one build per simulator, which must hold the shipped
# file list
for f in $(cat rtl/pnc.f); do
  grep -qx "$f" dv/top/files.f || { echo "dv/top/files.f lacks $f"; exit 1; }
done
top_tests=$(grep -v '^\s*#' dv/top/tests.list 2>/dev/null | grep -v '^\s*$')
if [ -n "$top_tests" ]; then
  for sim in icarus verilator; do
    SIM_BUILD_ONLY=1 scripts/sim.sh "$sim" dv/top/files.f tb_top "$out/top-$sim" \
      >"$out/top-$sim.build" 2>&1
    if grep -q "^BUILT " "$out/top-$sim.build"; then
      touch "$out/top-$sim/.built"
    else
      tail -30 "$out/top-$sim.build"
    fi
    for t in $top_tests; do
      echo "top/$t $sim dv/top/files.f tb_top $out/top-$sim +TEST=$t" >>"$list"
    done
  done
fi

run_one() {
  id=$1 sim=$2 filelist=$3 top=$4 build=$5
  shift 5
  if [ "${id%%/*}" = top ]; then
    [ -f "$build/.built" ] || { echo "FAIL $id ($sim): top-level build failed"; return 1; }
    SIM_REUSE=1 SIM_LOG="${id#top/}.log" scripts/sim.sh "$sim" "$filelist" "$top" "$build" "$@"
  else
    scripts/sim.sh "$sim" "$filelist" "$top" "$build" "$@"
  fi
}
export -f run_one

xargs -P "$jobs" -L 1 bash -c 'id=$0; out=$(run_one "$0" "$@" 2>&1); rc=$?; printf "%s\n" "$out" | sed "s|^|[$id $1] |"; echo "STATUS $id $1 $rc"' \
  <"$list" >"$out/results.txt"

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
echo "known failures that ran and failed as listed in $known: $known_fail"
echo "test: $pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ $((pass + known_fail)) -gt 0 ]
