`verilator_config

// The reference model computes sets, ways and ids as int and longint, so
// widths differ from the packed fields it compares against, and its helpers
// read only the low bits of their arguments.
lint_off -rule WIDTHEXPAND -file "*dv/filter/tb_filter.sv"
lint_off -rule WIDTHTRUNC -file "*dv/filter/tb_filter.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/filter/tb_filter.sv"

// The model state lives in the clocked process and is updated with blocking
// assignments on purpose, while every DUT input is driven non-blocking.
lint_off -rule BLKSEQ -file "*dv/filter/tb_filter.sv"
