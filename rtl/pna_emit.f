rtl/emit/pna_emit_pkg.sv
rtl/emit/pna_emit_rr.sv
rtl/emit/pna_emit_sched.sv
rtl/emit/pna_emit_ctl.sv
rtl/emit/pna_emit_store.sv
rtl/emit/pna_emit_pack.sv
rtl/emit/pna_emit_credit_packet.sv
rtl/emit/pna_emit_arb.sv
rtl/pna_emit.sv
