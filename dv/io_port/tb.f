dv/io_port/tb_rb_io_port.sv
