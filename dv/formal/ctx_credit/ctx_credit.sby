[tasks]
slots2_batch1
slots6_batch3

[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc bitwuzla

[script]
slots2_batch1: read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_credit_pkg.sv pna_ram_1r1w.sv pna_credit_grant.sv pna_ctx_credit_formal.sv --top pna_ctx_credit_formal -G Slots=2 -G Batch=1
slots6_batch3: read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_credit_pkg.sv pna_ram_1r1w.sv pna_credit_grant.sv pna_ctx_credit_formal.sv --top pna_ctx_credit_formal -G Slots=6 -G Batch=3
setundef -anyseq
prep -top pna_ctx_credit_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/common/pna_ram_1r1w.sv
../../../rtl/credit/pna_credit_pkg.sv
../../../rtl/credit/pna_credit_grant.sv
pna_ctx_credit_formal.sv
