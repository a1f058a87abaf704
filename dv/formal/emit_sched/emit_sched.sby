[options]
mode prove
timeout 1620

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_emit_pkg.sv pna_ram_1r1w.sv pna_emit_rr.sv pna_emit_sched.sv pna_emit_sched_formal.sv --top pna_emit_sched_formal
setundef -anyseq
prep -top pna_emit_sched_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/common/pna_ram_1r1w.sv
../../../rtl/emit/pna_emit_pkg.sv
../../../rtl/emit/pna_emit_rr.sv
../../../rtl/emit/pna_emit_sched.sv
pna_emit_sched_formal.sv
