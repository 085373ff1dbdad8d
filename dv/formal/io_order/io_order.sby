[tasks]
read_prove read prove
write_prove write prove
read_cover read cover
write_cover write cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30

[engines]
read_prove: smtbmc bitwuzla
write_prove: smtbmc bitwuzla
cover: smtbmc

[script]
read_prove: read_slang -DSYNTHESIS -I . --top io_order_check -G CHECK_WRITE=0 -G SLOTS=2 -G EXTRAS=1 rb_pkg.sv rb_fifo.sv rb_io_pick.sv rb_io_order.sv rb_io_read_out.sv rb_io_write_retire.sv io_order_check.sv
read_cover: read_slang -DSYNTHESIS -I . --top io_order_check -G CHECK_WRITE=0 rb_pkg.sv rb_fifo.sv rb_io_pick.sv rb_io_order.sv rb_io_read_out.sv rb_io_write_retire.sv io_order_check.sv
write: read_slang -DSYNTHESIS -I . --top io_order_check -G CHECK_WRITE=1 -G SLOTS=2 -G EXTRAS=1 rb_pkg.sv rb_fifo.sv rb_io_pick.sv rb_io_order.sv rb_io_read_out.sv rb_io_write_retire.sv io_order_check.sv
prep -top io_order_check

[files]
rtl/include/rb_assert.svh
rtl/rb_pkg.sv
rtl/rb_fifo.sv
rtl/rb_io_pick.sv
rtl/rb_io_order.sv
rtl/rb_io_read_out.sv
rtl/rb_io_write_retire.sv
dv/formal/io_order/io_order_check.sv
