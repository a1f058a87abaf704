[options]
mode cover
depth 20
timeout 960

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D EMIT_CTL_REACH pna_pkg.sv pna_emit_pkg.sv pna_ram_1r1w.sv pna_emit_ctl.sv pna_emit_store.sv pna_emit_pack.sv pna_emit_ctl_formal.sv --top pna_emit_ctl_formal
setundef -anyseq
prep -top pna_emit_ctl_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/common/pna_ram_1r1w.sv
../../../rtl/emit/pna_emit_pkg.sv
../../../rtl/emit/pna_emit_ctl.sv
../../../rtl/emit/pna_emit_store.sv
../../../rtl/emit/pna_emit_pack.sv
pna_emit_ctl_formal.sv
