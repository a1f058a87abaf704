[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL pna_ram_sp.sv pna_accum_bank.sv pna_accum_bank_formal.sv --top pna_accum_bank_formal
setundef -anyseq
prep -top pna_accum_bank_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/common/pna_ram_sp.sv
../../../rtl/accum/pna_accum_bank.sv
pna_accum_bank_formal.sv
