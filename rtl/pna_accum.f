rtl/accum/pna_accum_bank.sv
rtl/accum/pna_accum_alu.sv
rtl/pna_accum.sv
