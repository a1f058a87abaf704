+incdir+rtl/common
+incdir+rtl/sid_lpm
rtl/pna_pkg.sv
rtl/common/pna_ram_sp.sv
rtl/common/pna_ram_1r1w.sv
rtl/common/pna_fifo.sv
rtl/common/pna_skid.sv
rtl/accum/pna_accum_bank.sv
rtl/tblmgr/pna_tblmgr_ver.sv
rtl/credit/pna_credit_pkg.sv
rtl/credit/pna_credit_grant.sv
rtl/emit/pna_emit_pkg.sv
rtl/emit/pna_emit_rr.sv
rtl/emit/pna_emit_sched.sv
rtl/emit/pna_emit_ctl.sv
rtl/credit/pna_credit_rr.sv
rtl/ctx/pna_ctx_pkg.sv
rtl/ctx/pna_ctx_lookup.sv
rtl/ctx/pna_ctx_decide.sv
rtl/repl/pna_repl_pkg.sv
rtl/repl/pna_repl_wr.sv
rtl/repl/pna_repl_copy.sv
rtl/acl/pna_acl_pkg.sv
rtl/acl/pna_acl_match.sv
rtl/acl/pna_acl_upd.sv
rtl/pna_acl.sv
rtl/sid_lpm/pna_sid_lpm_lookup.sv
rtl/sid_lpm/pna_sid_lpm_mem.sv
rtl/sid_lpm/pna_sid_lpm_search.sv
rtl/sid_lpm/pna_sid_lpm_alloc.sv
rtl/sid_lpm/pna_sid_lpm_rebuild.sv
rtl/sid_lpm/pna_sid_lpm_mknode.sv
rtl/sid_lpm/pna_sid_lpm_walk.sv
rtl/sid_lpm/pna_sid_lpm_root.sv
rtl/sid_lpm/pna_sid_lpm_release.sv
rtl/sid_lpm/pna_sid_lpm_decide.sv
rtl/sid_lpm/pna_sid_lpm_bottom.sv
rtl/sid_lpm/pna_sid_lpm_gather.sv
rtl/sid_lpm/pna_sid_lpm_pathcopy.sv
rtl/sid_lpm/pna_sid_lpm_update.sv
rtl/sid_lpm/pna_sid_lpm_trie.sv
dv/formal/fifo/pna_fifo_formal.sv
dv/formal/skid/pna_skid_formal.sv
dv/formal/accum_bank/pna_accum_bank_formal.sv
dv/formal/tblmgr_ver/pna_tblmgr_ver_formal.sv
dv/formal/credit_grant/pna_credit_grant_formal.sv
dv/formal/emit_rr/pna_emit_rr_formal.sv
dv/formal/credit_rr/pna_credit_rr_formal.sv
dv/formal/emit_sched/pna_emit_sched_formal.sv
dv/formal/ctx_slot/pna_ctx_slot_formal.sv
dv/formal/ctx_credit/pna_ctx_credit_formal.sv
dv/formal/emit_order/pna_emit_order_formal.sv
dv/formal/repl_ring/pna_repl_ring_formal.sv
dv/formal/tbl_version/pna_tbl_version_formal.sv
dv/formal/sid_version/pna_sid_version_formal.sv
dv/formal/tb_formal.sv
