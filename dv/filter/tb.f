dv/filter/tb_rb_filter.sv
