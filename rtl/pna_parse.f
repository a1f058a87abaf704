rtl/parse/pna_parse_pkg.sv
rtl/parse/pna_parse_intake.sv
rtl/parse/pna_parse_outbuf.sv
rtl/parse/pna_parse_release.sv
rtl/pna_parse.sv
