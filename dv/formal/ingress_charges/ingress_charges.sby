[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL_CHARGES -D RB_AGENTS=2 -D RB_REQ_ENTRIES=16 -D RB_TRACKERS=4 -D RB_BI_ENTRIES=2 -I rtl/include rtl/rb_pkg.sv rtl/rb_ram_1r1w.sv rtl/rb_ram_fifo.sv rtl/rb_rr_arb.sv rtl/rb_ingress_charges.sv rtl/rb_ingress.sv formal_ingress_credits.sv --top formal_ingress_credits
prep -top formal_ingress_credits

[files]
rtl
dv/formal/ingress_credits/formal_ingress_credits.sv
