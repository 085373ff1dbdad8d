dv/ram/tb_rb_ram.sv
