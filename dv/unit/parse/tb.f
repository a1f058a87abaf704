+incdir+dv/unit/common
dv/unit/parse/parse_tb_pkg.sv
dv/unit/parse/tb_parse.sv
