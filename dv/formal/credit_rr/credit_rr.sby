[tasks]
width4
width5

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
width4: read_slang -D SYNTHESIS -D FORMAL pna_credit_rr.sv pna_credit_rr_formal.sv --top pna_credit_rr_formal -G Width=4
width5: read_slang -D SYNTHESIS -D FORMAL pna_credit_rr.sv pna_credit_rr_formal.sv --top pna_credit_rr_formal -G Width=5
prep -top pna_credit_rr_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/credit/pna_credit_rr.sv
pna_credit_rr_formal.sv
