[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D RB_AGENTS=2 -D RB_REQ_ENTRIES=16 -D RB_TRACKERS=4 -D RB_BI_ENTRIES=2 -D RB_FILTER_SETS=4 -D RB_FILTER_BANKS=2 -D RB_FILTER_WAYS=2 -I rtl/include rtl/rb_pkg.sv rtl/rb_ram_1p.sv rtl/rb_secded_enc.sv rtl/rb_secded_dec.sv rtl/rb_line_cam.sv rtl/rb_filter_bank.sv rtl/rb_filter_wq.sv rtl/rb_filter_victim.sv rtl/rb_filter_decide.sv rtl/rb_filter_commit.sv rtl/rb_filter.sv formal_owner_excl.sv --top formal_owner_excl
prep -top formal_owner_excl

[files]
rtl
dv/formal/owner_excl/formal_owner_excl.sv
