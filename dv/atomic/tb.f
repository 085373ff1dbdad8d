dv/atomic/tb_rb_atomic.sv
