dv/tracker/tb_rb_tracker.sv
