rtl/credit/pna_credit_pkg.sv
rtl/credit/pna_credit_rr.sv
rtl/credit/pna_credit_grant.sv
rtl/credit/pna_credit_parent.sv
rtl/credit/pna_credit_intake.sv
rtl/credit/pna_credit_jobs.sv
rtl/pna_credit.sv
