#!/usr/bin/env bash
# =============================================================================
# sim.sh : build and run one testbench in Icarus or Verilator
# =============================================================================
# usage: sim.sh SIM FILELIST TOP BUILD_DIR [PLUSARG ...]
# The run passes only if the simulator exits 0 and prints a RESULT line with
# zero failures.
set -u
sim=$1 filelist=$2 top=$3 build=$4
shift 4
mkdir -p "$build"
log="$build/run.log"

case "$sim" in
  icarus)
    iverilog -g2012 -Wall -Wno-timescale -Wno-portbind -Wno-implicit-dimensions \
      -I rtl -s "$top" -o "$build/sim.vvp" -f "$filelist" >"$build/build.log" 2>&1 \
      || { cat "$build/build.log"; echo "BUILD FAILED $top ($sim)"; exit 1; }
    vvp -n "$build/sim.vvp" "$@" >"$log" 2>&1
    rc=$?
    ;;
  verilator)
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 --x-assign unique --x-initial unique -j 4 \
      -Irtl --top-module "$top" -Mdir "$build/obj" -f "$filelist" \
      >"$build/build.log" 2>&1 \
      || { tail -50 "$build/build.log"; echo "BUILD FAILED $top ($sim)"; exit 1; }
    "$build/obj/V$top" +verilator+rand+reset+2 +verilator+seed+1 "$@" >"$log" 2>&1
    rc=$?
    ;;
  *)
    echo "unknown simulator $sim"; exit 2 ;;
esac

result=$(grep -E '^RESULT ' "$log" | tail -1)
if [ "$rc" -ne 0 ] || [ -z "$result" ] || ! echo "$result" | grep -qE ' 0 failed'; then
  tail -40 "$log"
  echo "FAIL $top ($sim) ${result:-no RESULT line} rc=$rc"
  exit 1
fi
echo "PASS $top ($sim) $result"
