# The ring is proved at 16 lines (RingLineW 4), with a record FIFO of 2 and up to 4 copies of a
# frame, against the 512 lines, 32 records and 64 copies of pna_repl. The writer and the copy
# engine keep their pointers one line index wide, so that they wrap by overflow, and their space
# counts one bit wider, so the wrap and the full and empty ring are the same logic as built. The
# 512-line proof is dropped, in CI and outside it, and tb_formal simulates this harness at 512 lines.
[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_pkg.sv pna_repl_pkg.sv pna_fifo.sv pna_repl_wr.sv pna_repl_copy.sv pna_repl_ring_formal.sv --top pna_repl_ring_formal -G RingLineW=4 -G Records=2 -G Children=4
prep -top pna_repl_ring_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/repl/pna_repl_pkg.sv
../../../rtl/common/pna_fifo.sv
../../../rtl/repl/pna_repl_wr.sv
../../../rtl/repl/pna_repl_copy.sv
pna_repl_ring_formal.sv
