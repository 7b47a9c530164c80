# =============================================================================
# mutant_equiv.tcl : equivalence of one mutant with the design
# =============================================================================
# Environment: EQUIV_TOP (module), EQUIV_ORIG (file the row changes) and
# EQUIV_GATE (its mutated copy). Gold and mutant are matched by name, every
# matched signal gets an equivalence cell, and the check fails unless each
# cell is proved, first combinationally and then by temporal induction.

set files [split [string trim [read [open rtl/pnc.f]]] "\n"]
set top $::env(EQUIV_TOP)
set gate_files [lmap f $files {expr {$f eq $::env(EQUIV_ORIG) ? $::env(EQUIV_GATE) : $f}}]

proc load {name flist} {
  global top
  yosys read_slang -D SYNTHESIS -I rtl --top $top {*}$flist
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten
  yosys memory -nomap
  yosys memory_map
  yosys opt_clean
  yosys rename $top $name
  yosys design -stash $name
}

load gold $files
load gate $gate_files

yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
