# =============================================================================
# mutant_equiv.tcl : equivalence of one mutant with the design
# =============================================================================
# Environment: EQUIV_TOP (module), EQUIV_ORIG (file the row changes),
# EQUIV_GATE (its mutated copy), EQUIV_UNMATCHED (signals left unmatched) and
# EQUIV_SEQ (time steps). Gold and mutant are matched by name, every matched
# signal gets an equivalence cell, and the check fails unless each cell is
# proved, first from its own cone and then by temporal induction over all.
# Both copies start from one state, which every cell holds in its first
# cycle. Induction over EQUIV_SEQ steps needs the cells to hold in the first
# EQUIV_SEQ - 1 cycles, so above 2 steps a bounded check from one shared start
# state, every register of the mutant tied to its gold twin, covers them.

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
set seq $::env(EQUIV_SEQ)
yosys equiv_make -blacklist $::env(EQUIV_UNMATCHED) gold gate equiv
yosys hierarchy -top equiv

# Base cycles
if {$seq > 2} {
  yosys equiv_miter -assert base equiv
  yosys tee -q -o $::env(EQUIV_OUT)/regs.txt select -list base/t:*dff* %co:+\[Q\] base/t:*dff* %d
  set ties {}
  foreach line [split [read [open $::env(EQUIV_OUT)/regs.txt]] "\n"] {
    if {[regexp {^base/(.*)_gold$} $line -> name]} {
      lappend ties -set-at 1 "\\${name}_gold" "\\${name}_gate"
    }
  }
  yosys sat -seq [expr {$seq - 1}] -prove-asserts -verify {*}$ties base
  yosys delete base
}

# Induction
yosys equiv_simple -seq $seq
yosys equiv_induct -seq $seq
yosys equiv_status -assert
