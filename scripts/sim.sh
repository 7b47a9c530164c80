#!/usr/bin/env bash
# =============================================================================
# sim.sh : build and run one testbench in Icarus or Verilator
# =============================================================================
# usage: sim.sh SIM "FILELIST ..." TOP BUILD_DIR [PLUSARG ...]
# SIM_BUILD_ONLY=1 stops after the build, SIM_REUSE=1 runs an existing build,
# SIM_LOG names the run log and SIM_JOBS the C++ compile jobs.
# SIM_STOP_ON_FAIL=1 ends the run at its first FAIL line, which every
# testbench prints only after counting a failed check. SIM_COVERAGE=1
# builds Verilator with line, branch and cover-point coverage of the RTL and
# of dv/top/pnc_cover.sv, and each run writes its data next to its log. The
# run passes only if the simulator exits 0 and its last RESULT line shows
# zero failures.
set -u
sim=$1 filelist=$2 top=$3 build=$4
shift 4
mkdir -p "$build"
fargs=()
for f in $filelist; do fargs+=(-f "$f"); done
log="$build/${SIM_LOG:-run.log}"

# Simulator run into the log, stopped early on request
run_logged() {
  if [ "${SIM_STOP_ON_FAIL:-0}" != 1 ]; then
    "$@" >"$log" 2>&1
    return
  fi
  # Line buffering, or a short log reaches the file only at exit
  : >"$log"
  stdbuf -oL -eL "$@" >>"$log" 2>&1 &
  local pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    if grep -qE '^[[:space:]]*([0-9.]+[[:space:]]*[a-z]*[[:space:]]+)?FAIL ' "$log"; then
      kill "$pid" 2>/dev/null
      wait "$pid"
      echo "stopped at the first failing check" >>"$log"
      return 1
    fi
    sleep 0.5
  done
  wait "$pid"
}

case "$sim" in
  icarus)
    if [ "${SIM_REUSE:-0}" != 1 ] || [ ! -f "$build/sim.vvp" ]; then
      iverilog -g2012 -Wall -Wno-timescale -Wno-portbind -Wno-implicit-dimensions \
        -Wno-sensitivity-entire-array -Wno-sensitivity-entire-vector \
        -I rtl -s "$top" -o "$build/sim.vvp" "${fargs[@]}" >"$build/build.log" 2>&1 \
        || { cat "$build/build.log"; echo "BUILD FAILED $top ($sim)"; exit 1; }
    fi
    [ "${SIM_BUILD_ONLY:-0}" = 1 ] && { echo "BUILT $top ($sim)"; exit 0; }
    run_logged vvp -n "$build/sim.vvp" "$@"
    rc=$?
    ;;
  verilator)
    # Code run once (constructors, initial blocks) is compiled without
    # optimization and the rest at -O1 rather than the default -Os, which
    # shortens the C++ compile. Where ccache is installed, the builds share
    # one cache (CCACHE_DIR, by default build/ccache), so the Verilator
    # runtime is compiled once per set of flags rather than once per build.
    make_flags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
    if command -v ccache >/dev/null; then
      export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
      make_flags="OBJCACHE=ccache $make_flags"
    fi
    cov=()
    if [ "${SIM_COVERAGE:-0}" = 1 ]; then
      # Testbench code other than the cover points stays uninstrumented
      printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' \
        'coverage_on -file "dv/top/pnc_cover.sv"' >"$build/coverage.vlt"
      cov=(--coverage-line --coverage-user "$build/coverage.vlt")
    fi
    # The C++ is compiled after Verilator has exited, because the front end
    # of tb_top stays resident at about 11 GB while its own build runs.
    if [ "${SIM_REUSE:-0}" != 1 ] || [ ! -x "$build/obj/V$top" ]; then
      { verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          -O2 --x-assign unique --x-initial unique "${cov[@]}" \
          --output-split 10000 \
          -Irtl --top-module "$top" -Mdir "$build/obj" "${fargs[@]}" \
          && make -C "$build/obj" -f "V$top.mk" -j "${SIM_JOBS:-4}" $make_flags "V$top"; } \
        >"$build/build.log" 2>&1 \
        || { tail -50 "$build/build.log"; echo "BUILD FAILED $top ($sim)"; exit 1; }
    fi
    [ "${SIM_BUILD_ONLY:-0}" = 1 ] && { echo "BUILT $top ($sim)"; exit 0; }
    covfile=()
    [ ${#cov[@]} -gt 0 ] && covfile=("+verilator+coverage+file+${log%.log}.dat")
    run_logged "$build/obj/V$top" +verilator+rand+reset+2 +verilator+seed+1 "${covfile[@]}" "$@"
    rc=$?
    ;;
  *)
    echo "unknown simulator $sim"; exit 2 ;;
esac

result=$(grep -E '^RESULT ' "$log" | tail -1)
if [ "$rc" -ne 0 ] || [ -z "$result" ] || ! echo "$result" | grep -qE ' 0 failed'; then
  grep -E 'FAIL|ERROR|Error|error|Assert' "$log" | head -20
  tail -5 "$log"
  echo "FAIL $top ($sim) $* ${result:-no RESULT line} rc=$rc"
  exit 1
fi
echo "PASS $top ($sim) $* $result"
