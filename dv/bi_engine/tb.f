dv/bi_engine/tb_rb_bi_engine.sv
