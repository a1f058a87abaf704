[options]
mode prove
depth 3
timeout 960

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL pna_pkg.sv pna_acl_pkg.sv pna_ram_sp_watch.sv pna_acl_match.sv pna_acl_upd.sv pna_acl.sv pna_tblmgr_ver.sv pna_tbl_version_formal.sv --top pna_tbl_version_formal
setundef -anyseq
prep -top pna_tbl_version_formal

[files]
../../../rtl/common/pna_assert.svh
../../../rtl/pna_pkg.sv
../../../rtl/acl/pna_acl_pkg.sv
../../../rtl/acl/pna_acl_match.sv
../../../rtl/acl/pna_acl_upd.sv
../../../rtl/pna_acl.sv
../../../rtl/tblmgr/pna_tblmgr_ver.sv
pna_ram_sp_watch.sv
pna_tbl_version_formal.sv
