rtl/csr/pna_csr_arb.sv
rtl/csr/pna_csr_rmw.sv
rtl/csr/pna_csr_cnt.sv
rtl/csr/pna_csr_cmdq.sv
rtl/csr/pna_csr_axil.sv
rtl/pna_csr.sv
