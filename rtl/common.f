+incdir+rtl/common
rtl/pna_pkg.sv
rtl/common/pna_ram_sp.sv
rtl/common/pna_ram_1r1w.sv
rtl/common/pna_fifo.sv
rtl/common/pna_skid.sv
rtl/common/pna_rst_sync.sv
