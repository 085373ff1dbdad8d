[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
read_slang -D RB_AGENTS=4 -D RB_REQ_ENTRIES=16 -D RB_TRACKERS=4 -D RB_BI_ENTRIES=2 -I rtl/include rtl/rb_pkg.sv rtl/rb_ram_1r1w.sv rtl/rb_ram_fifo.sv rtl/rb_req_lists.sv rtl/rb_req_buffer.sv rtl/rb_arbiter.sv formal_replay_progress.sv --top formal_replay_progress
prep -top formal_replay_progress

[files]
rtl
dv/formal/replay_progress/formal_replay_progress.sv
dv/formal/include/skip_spacing.svh
