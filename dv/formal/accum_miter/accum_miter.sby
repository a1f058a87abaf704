[options]
mode prove
depth 2
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL pna_pkg.sv pna_ram_sp_shared.sv pna_accum_bank.sv pna_accum_alu.sv pna_accum.sv pna_accum_mutant.sv pna_accum_miter.sv --top pna_accum_miter
prep -top pna_accum_miter

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/accum/pna_accum_bank.sv
../../../rtl/accum/pna_accum_alu.sv
../../../rtl/pna_accum.sv
pna_ram_sp_shared.sv
pna_accum_miter.sv
pna_accum_mutant.sv
