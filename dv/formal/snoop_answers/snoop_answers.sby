[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D RB_TRACKERS=8 -D RB_BI_ENTRIES=2 -D RB_AGENTS=4 -I rtl/include rtl/rb_pkg.sv rtl/rb_ram_1r1w.sv rtl/rb_ram_fifo.sv rtl/rb_snoop_engine.sv formal_snoop_answers.sv --top formal_snoop_answers
prep -top formal_snoop_answers

[files]
rtl
dv/formal/snoop_answers/formal_snoop_answers.sv
dv/formal/include/snoop_engine_env.svh
