[tasks]
lists
replay

[options]
lists: mode prove
lists: depth 1
replay: mode prove
replay: depth 1

[engines]
smtbmc bitwuzla

[script]
lists: read_slang -D RB_AGENTS=2 -D RB_REQ_ENTRIES=4 -D RB_TRACKERS=2 -D RB_BI_ENTRIES=2 -I rtl/include rtl/rb_pkg.sv rtl/rb_ram_1r1w.sv rtl/rb_ram_fifo.sv rtl/rb_req_lists.sv rtl/rb_req_buffer.sv formal_buffer_lists.sv --top formal_buffer_lists
replay: read_slang -D FORMAL_REPLAY -D RB_AGENTS=2 -D RB_REQ_ENTRIES=4 -D RB_TRACKERS=2 -D RB_BI_ENTRIES=2 -I rtl/include rtl/rb_pkg.sv rtl/rb_ram_1r1w.sv rtl/rb_ram_fifo.sv rtl/rb_req_lists.sv rtl/rb_req_buffer.sv formal_buffer_lists.sv --top formal_buffer_lists
prep -top formal_buffer_lists

[files]
rtl
dv/formal/buffer_lists/formal_buffer_lists.sv
