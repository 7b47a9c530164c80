[options]
mode bmc
depth 60

[engines]
abc bmc3

[script]
read_slang -G DOM=16 --top pnc_formal_domain_seq pnc_pkg.sv pnc_seq_timer.sv pnc_seq_event.sv pnc_seq_ret.sv pnc_domain_seq.sv formal_domain_seq.sv
prep -top pnc_formal_domain_seq

[files]
../../rtl/pnc_pkg.sv
../../rtl/pnc_seq_timer.sv
../../rtl/pnc_seq_event.sv
../../rtl/pnc_seq_ret.sv
../../rtl/pnc_domain_seq.sv
formal_domain_seq.sv
