[tasks]
depth3
depth4

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
depth3: read_slang -D SYNTHESIS -D FORMAL pna_fifo.sv pna_fifo_formal.sv --top pna_fifo_formal -G Depth=3
depth4: read_slang -D SYNTHESIS -D FORMAL pna_fifo.sv pna_fifo_formal.sv --top pna_fifo_formal -G Depth=4
prep -top pna_fifo_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/common/pna_fifo.sv
pna_fifo_formal.sv
