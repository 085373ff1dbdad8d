dv/req_side/tb_rb_req_side.sv
