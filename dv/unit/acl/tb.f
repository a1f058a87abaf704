+incdir+dv/unit/acl
dv/unit/acl/tb_acl_if.sv
dv/unit/acl/tb_acl_pkg.sv
dv/unit/acl/tb_acl.sv
