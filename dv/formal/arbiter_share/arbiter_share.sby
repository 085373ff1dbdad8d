[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
read_slang -D RB_AGENTS=4 -D RB_REQ_ENTRIES=16 -D RB_TRACKERS=4 -D RB_BI_ENTRIES=2 -I rtl/include rtl/rb_pkg.sv rtl/rb_arbiter.sv formal_arbiter_share.sv --top formal_arbiter_share
prep -top formal_arbiter_share

[files]
rtl
dv/formal/arbiter_share/formal_arbiter_share.sv
dv/formal/include/skip_spacing.svh
