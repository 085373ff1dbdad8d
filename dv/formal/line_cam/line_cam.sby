[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D RB_TRACKERS=8 -D RB_BI_ENTRIES=2 -D RB_AGENTS=4 -I rtl/include rtl/rb_pkg.sv rtl/rb_line_cam.sv formal_line_cam.sv --top formal_line_cam
prep -top formal_line_cam

[files]
rtl
dv/formal/line_cam/formal_line_cam.sv
