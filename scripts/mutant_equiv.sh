#!/usr/bin/env bash
# =============================================================================
# mutant_equiv.sh : prove one mutant row equivalent in Yosys
# =============================================================================
# usage: mutant_equiv.sh ID [SIGNAL ...]
# Each SIGNAL is left unmatched, for a register whose value the mutant
# changes and for the nets computed from it. Every other signal, outputs
# included, must then be proved equal. EQUIV_SEQ (default 2) sets the time
# steps of each proof.
set -eu
id=$1
shift
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
[ -n "$row" ] || { echo "no row $id"; exit 2; }
unit=$(cut -f2 <<<"$row")
file=$(cut -f3 <<<"$row")
out=build/equiv/$id
mkdir -p "$out"

# The row's old text is replaced on its one line, as scripts/mutants.py does
python3 - "$row" "$out/$(basename "$file")" <<'PY'
import sys
_, _, path, _, _, old, new, _, _ = sys.argv[1].split("\t")
lines = open(path).read().split("\n")
found = [i for i, text in enumerate(lines) if text.strip() == old]
if len(found) != 1:
    sys.exit(f"line not found once: {old}")
lines[found[0]] = lines[found[0]].replace(old, new)
open(sys.argv[2], "w").write("\n".join(lines))
PY

printf '%s\n' "$@" >"$out/unmatched.txt"
export TMPDIR=/tmp
export EQUIV_SEQ=${EQUIV_SEQ:-2} EQUIV_OUT=$out EQUIV_UNMATCHED=$out/unmatched.txt
export EQUIV_TOP=$unit EQUIV_ORIG=$file EQUIV_GATE=$out/$(basename "$file")
yosys -q -l "$out/yosys.log" -c syn/mutant_equiv.tcl
echo "EQUIVALENT $id"
