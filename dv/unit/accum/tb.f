dv/unit/accum/tb_accum_pkg.sv
dv/unit/accum/tb_accum.sv
