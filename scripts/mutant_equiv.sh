#!/usr/bin/env bash
# =============================================================================
# mutant_equiv.sh : prove one mutant row equivalent in eqy
# =============================================================================
# usage: mutant_equiv.sh ID [SIGNAL ...]
# Each SIGNAL is left unmatched, for a register whose value the mutant
# changes and for the nets computed from it. Every other signal, outputs
# included, must then be proved equal by eqy. Each partition is tried first
# by induction over EQUIV_DEPTH steps (default 2) in Yosys's own solver, then
# in SymbiYosys where that does not decide it, and last by property-directed
# reachability, which finds its own invariant.
set -eu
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
