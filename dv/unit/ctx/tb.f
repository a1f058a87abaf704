+incdir+dv/unit/ctx
dv/unit/ctx/tb_ctx_pkg.sv
dv/unit/ctx/tb_ctx.sv
