[tasks]
safe
fair

[options]
mode prove
safe: depth 3

[engines]
safe: smtbmc yices
fair: abc pdr

[script]
safe: read_slang -D SYNTHESIS -I rtl --top fv_write_order rtl/tk_pkg.sv rtl/tk_path_ctrl.sv fv_write_order.sv
fair: read_slang -D SYNTHESIS -D FV_FAIR -I rtl --top fv_write_order rtl/tk_pkg.sv rtl/tk_path_ctrl.sv fv_write_order.sv
prep -top fv_write_order

[files]
rtl/tk_pkg.sv ../../rtl/tk_pkg.sv
rtl/tk_assert.svh ../../rtl/tk_assert.svh
rtl/tk_path_ctrl.sv ../../rtl/tk_path_ctrl.sv
fv_write_order.sv fv_write_order.sv
