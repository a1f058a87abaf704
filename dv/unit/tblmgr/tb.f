+incdir+dv/unit/tblmgr
dv/unit/tblmgr/tb_tblmgr.sv
dv/unit/tblmgr/tb_tblmgr_regs.c
