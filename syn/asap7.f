+define+PNA_ASAP7
+define+SYNTHESIS
-f rtl/pna.f
rtl/common/pna_asap7_sp_macro.sv
rtl/common/pna_asap7_1r1w_macro.sv
syn/asap7/pna_asap7_macros.v
