`verilator_config

// The package serves every unit and every build, so a run on one unit sees
// constants it never reads, and the field functions read only their own field.
lint_off -rule UNUSEDPARAM -file "*rtl/rb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rb_pkg.sv"

// Macro tiles round the width up to whole macros, so the top bits of the last
// column are written as zero and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rb_ram_1p.sv" -match "*rdata_row*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rb_ram_1r1w.sv" -match "*rdata_row*"

// The assertion macros disable on rst_ni inside clocked properties, and lint
// counts that as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// Outputs a user has no need for are connected by name and left open, which
// keeps every port of the instance visible at the instantiation.
lint_off -rule PINCONNECTEMPTY -file "*"

// The I/O slave ports keep their final widths while the I/O unit is not built,
// so their inputs are not read yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rb_home_slice.sv" -match "*'io_*"
