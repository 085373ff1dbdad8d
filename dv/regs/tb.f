dv/regs/tb_rb_regs.sv
