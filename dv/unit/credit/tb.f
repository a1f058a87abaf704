dv/unit/credit/credit_model.sv
dv/unit/credit/tb_credit.sv
