#!/usr/bin/env bash
# =============================================================================
# mutant_equiv.sh : prove one mutant row equivalent in eqy or a miter
# =============================================================================
# usage: mutant_equiv.sh ID [SIGNAL ...]
#        mutant_equiv.sh --miter ID
# Each SIGNAL is left unmatched, for a register whose value the mutant
# changes and for the nets computed from it. Every other signal, outputs
# included, must then be proved equal by eqy. Each partition is tried first
# by induction over EQUIV_DEPTH steps (default 2) in Yosys's own solver, then
# in SymbiYosys where that does not decide it, and last by property-directed
# reachability, which finds its own invariant.
#
# With --miter, the unit and its mutant copy, renamed <unit>_mutant, run side
# by side in the harness formal/<name>_equiv/ of the unit, which compares
# every output and holds the helper invariants of the proof, and whose
# miter.ys, if present, adds Yosys commands after prep. SymbiYosys proves it
# by k-induction in bitwuzla over MITER_DEPTH steps (default 2), which yices
# did not finish in five minutes. MITER_MODE=bmc and MITER_LEMMAS=0 turn it
# into a bounded search for a differing output.
set -eu
miter=0
if [ "${1:-}" = --miter ]; then
  miter=1
  shift
fi
id=$1
shift
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
[ -n "$row" ] || { echo "no row $id"; exit 2; }
unit=$(cut -f2 <<<"$row")
file=$(cut -f3 <<<"$row")
out=build/equiv/$id
gate=$out/$(basename "$file")
rm -rf "$out"
mkdir -p "$out"

python3 scripts/mutants.py apply "$id" "$gate"

export TMPDIR=/tmp

# Miter of the unit and its renamed mutant copy
if [ "$miter" = 1 ]; then
  name=${unit#pnc_}
  harness=formal/${name}_equiv/formal_${name}_equiv.sv
  [ -f "$harness" ] || { echo "no miter harness $harness"; exit 2; }
  mutant=$out/${unit}_mutant.sv
  sed "s/^module $unit\$/module ${unit}_mutant/" "$gate" >"$mutant"
  [ "$(grep -c "^module ${unit}_mutant\$" "$mutant")" = 1 ] \
    || { echo "module $unit not renamed in the mutant copy"; exit 2; }
  sources=$(tr '\n' ' ' <rtl/pnc.f)
  {
    echo "[options]"
    echo "mode ${MITER_MODE:-prove}"
    echo "depth ${MITER_DEPTH:-2}"
    echo
    echo "[engines]"
    echo "smtbmc bitwuzla"
    echo
    echo "[script]"
    echo "read_slang -D SYNTHESIS --no-implicit-memories -G LEMMAS=${MITER_LEMMAS:-1} --top pnc_formal_${name}_equiv" \
      "$(for f in $sources; do basename "$f"; done | tr '\n' ' ')$(basename "$mutant")" \
      "$(basename "$harness")"
    echo "prep -top pnc_formal_${name}_equiv"
    [ ! -f "formal/${name}_equiv/miter.ys" ] || grep -v '^#' "formal/${name}_equiv/miter.ys"
    echo
    echo "[files]"
    for f in $sources "$mutant" "$harness"; do realpath "$f"; done
  } >"$out/$id.sby"
  start=$(date +%s)
  timeout "${MITER_TIMEOUT:-1800}" sby -f -d "$out/sby" "$out/$id.sby" >"$out/sby.log" 2>&1 || true
  status=$(awk '{print $1}' "$out/sby/status" 2>/dev/null || true)
  grep -E "failed assertion|summary: (engine|successful)" "$out/sby.log" | sed 's/^SBY [0-9:]* //' || true
  echo "sby ${status:-NO_STATUS} in $(($(date +%s) - start)) s"
  if [ "$status" != PASS ]; then
    echo "NOT PROVED $id"
    exit 1
  fi
  echo "EQUIVALENT $id"
  exit 0
fi

# Design read. Memories are mapped to registers, because eqy leaves the read
# data of a memory cell as a cut point that no partition proves.
read_design() {
  echo "read_slang -D SYNTHESIS -I rtl --top $unit $*"
  echo "hierarchy -check -top $unit"
  echo "proc"
  echo "flatten"
  echo "memory -nomap"
  echo "memory_map"
  echo "opt_clean"
}
files=$(tr '\n' ' ' <rtl/pnc.f)
{
  echo "[gold]"
  read_design $files
  echo
  echo "[gate]"
  read_design ${files/$file/$gate}
  echo
  echo "[match *]"
  for signal in "$@"; do
    echo "gold-nomatch $signal"
    echo "gate-nomatch $signal"
  done
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth ${EQUIV_DEPTH:-2}"
  echo "timeout 120"
  echo
  echo "[strategy induct]"
  echo "use sby"
  echo "depth ${EQUIV_DEPTH:-2}"
  echo "engine smtbmc yices"
  echo
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
} >"$out/$id.eqy"

eqy -j 2 -d "$out/eqy" "$out/$id.eqy" >"$out/eqy.log" 2>&1 || true
grep -E "Failed to prove|Cannot find" "$out/eqy.log" || true
tail -n 1 "$out/eqy.log"

# A signal name that matches nothing would leave the row's claim unchecked
if grep -q "Cannot find" "$out/eqy.log" || [ ! -f "$out/eqy/PASS" ]; then
  echo "NOT PROVED $id"
  exit 1
fi
echo "EQUIVALENT $id"
