+incdir+rtl/include
rtl/rb_pkg.sv
rtl/rb_ram_1p.sv
rtl/rb_ram_1r1w.sv
