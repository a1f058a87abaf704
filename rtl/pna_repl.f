rtl/repl/pna_repl_pkg.sv
rtl/repl/pna_repl_grp.sv
rtl/repl/pna_repl_child.sv
rtl/repl/pna_repl_wr.sv
rtl/repl/pna_repl_copy.sv
rtl/pna_repl.sv
