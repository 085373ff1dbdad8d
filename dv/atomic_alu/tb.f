dv/atomic_alu/tb_rb_atomic_alu.sv
