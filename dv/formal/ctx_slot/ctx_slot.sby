[tasks]
slots2
fanin3_slots3

[options]
mode prove
depth 2
timeout 2460

[engines]
smtbmc bitwuzla

[script]
slots2: read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_ctx_pkg.sv pna_ram_sp.sv pna_fifo.sv pna_ctx_lookup.sv pna_ctx_decide.sv pna_ctx_slot_formal.sv --top pna_ctx_slot_formal -G Slots=2
fanin3_slots3: read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_ctx_pkg.sv pna_ram_sp.sv pna_fifo.sv pna_ctx_lookup.sv pna_ctx_decide.sv pna_ctx_slot_formal.sv --top pna_ctx_slot_formal -G Slots=3 -G Producers=3
setundef -anyseq
prep -top pna_ctx_slot_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/common/pna_ram_sp.sv
../../../rtl/common/pna_fifo.sv
../../../rtl/ctx/pna_ctx_pkg.sv
../../../rtl/ctx/pna_ctx_lookup.sv
../../../rtl/ctx/pna_ctx_decide.sv
pna_ctx_slot_formal.sv
