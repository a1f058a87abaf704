-f rtl/common.f
-f rtl/pna_parse.f
-f rtl/pna_sid_lpm.f
-f rtl/pna_acl.f
-f rtl/pna_ctx.f
-f rtl/pna_accum.f
-f rtl/pna_credit.f
-f rtl/pna_repl.f
-f rtl/pna_emit.f
-f rtl/pna_tblmgr.f
-f rtl/pna_csr.f
rtl/pna_top.sv
