[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL_GUARANTEE -I rtl/include rtl/rb_pkg.sv rtl/rb_regulator.sv formal_regulator.sv --top formal_regulator
prep -top formal_regulator

[files]
rtl
dv/formal/regulator/formal_regulator.sv
