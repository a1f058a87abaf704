dv/unit/repl/tb_repl_pkg.sv
dv/unit/repl/tb_repl.sv
