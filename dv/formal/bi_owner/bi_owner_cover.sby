[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -D RB_TRACKERS=8 -D RB_BI_ENTRIES=4 -D RB_AGENTS=4 -I rtl/include rtl/rb_pkg.sv rtl/rb_rr_arb.sv rtl/rb_group_arb.sv rtl/rb_trk_sched.sv rtl/rb_bi_engine.sv formal_bi_owner.sv --top formal_bi_owner
prep -top formal_bi_owner

[files]
rtl
dv/formal/bi_owner/formal_bi_owner.sv
