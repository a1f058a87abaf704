+incdir+dv/top
dv/top/pna_tb_if.sv
dv/top/pna_tb_pkg.sv
dv/top/tb_top.sv
