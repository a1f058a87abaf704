+incdir+dv/unit/common
+incdir+dv/unit/emit
dv/unit/emit/emit_tb_pkg.sv
dv/unit/emit/tb_emit.sv
