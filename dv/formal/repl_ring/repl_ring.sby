[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_pkg.sv pna_repl_pkg.sv pna_fifo.sv pna_repl_wr.sv pna_repl_copy.sv pna_repl_ring_formal.sv --top pna_repl_ring_formal
prep -top pna_repl_ring_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/repl/pna_repl_pkg.sv
../../../rtl/common/pna_fifo.sv
../../../rtl/repl/pna_repl_wr.sv
../../../rtl/repl/pna_repl_copy.sv
pna_repl_ring_formal.sv
