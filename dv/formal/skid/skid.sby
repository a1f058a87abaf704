[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL pna_skid.sv pna_skid_formal.sv --top pna_skid_formal
prep -top pna_skid_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/common/pna_skid.sv
pna_skid_formal.sv
