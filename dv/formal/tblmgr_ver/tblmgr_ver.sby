[options]
mode prove
timeout 180

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL pna_tblmgr_ver.sv pna_tblmgr_ver_formal.sv --top pna_tblmgr_ver_formal
prep -top pna_tblmgr_ver_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/tblmgr/pna_tblmgr_ver.sv
pna_tblmgr_ver_formal.sv
