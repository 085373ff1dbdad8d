[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D RB_TRACKERS=8 -D RB_BI_ENTRIES=2 -D RB_AGENTS=4 -I rtl/include rtl/rb_pkg.sv rtl/rb_tracker_pool.sv formal_tracker_pool.sv --top formal_tracker_pool
prep -top formal_tracker_pool

[files]
rtl
dv/formal/tracker_pool/formal_tracker_pool.sv
