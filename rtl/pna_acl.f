rtl/acl/pna_acl_pkg.sv
rtl/acl/pna_acl_match.sv
rtl/acl/pna_acl_upd.sv
rtl/pna_acl.sv
