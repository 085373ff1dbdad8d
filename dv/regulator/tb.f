dv/regulator/tb_rb_regulator.sv
