dv/unit/sid_lpm/sid_lpm_ref.sv
dv/unit/sid_lpm/tb_sid_lpm.sv
