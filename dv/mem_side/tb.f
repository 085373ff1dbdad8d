dv/mem_side/tb_rb_mem_side.sv
