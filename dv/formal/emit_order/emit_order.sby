[tasks]
slots2
slots3

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
slots2: read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_emit_pkg.sv pna_ram_1r1w.sv pna_emit_rr.sv pna_emit_sched.sv pna_emit_ctl.sv pna_emit_order_formal.sv --top pna_emit_order_formal -G Slots=2
slots3: read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_emit_pkg.sv pna_ram_1r1w.sv pna_emit_rr.sv pna_emit_sched.sv pna_emit_ctl.sv pna_emit_order_formal.sv --top pna_emit_order_formal -G Slots=3
setundef -anyseq
prep -top pna_emit_order_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/common/pna_ram_1r1w.sv
../../../rtl/emit/pna_emit_pkg.sv
../../../rtl/emit/pna_emit_rr.sv
../../../rtl/emit/pna_emit_sched.sv
../../../rtl/emit/pna_emit_ctl.sv
pna_emit_order_formal.sv
