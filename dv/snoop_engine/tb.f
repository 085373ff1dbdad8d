dv/snoop_engine/tb_rb_snoop_engine.sv
