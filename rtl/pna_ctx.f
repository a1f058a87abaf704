rtl/ctx/pna_ctx_pkg.sv
rtl/ctx/pna_ctx_lookup.sv
rtl/ctx/pna_ctx_decide.sv
rtl/ctx/pna_ctx_queue.sv
rtl/pna_ctx.sv
