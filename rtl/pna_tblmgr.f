rtl/tblmgr/pna_tblmgr_decode.sv
rtl/tblmgr/pna_tblmgr_ver.sv
rtl/pna_tblmgr.sv
