[tasks]
safe
fair

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
safe: read_slang -D SYNTHESIS -I rtl --top fv_queue -G UQ_ENTRIES=12 rtl/tk_pkg.sv rtl/tk_uop_queue.sv fv_queue.sv
fair: read_slang -D SYNTHESIS -D FV_FAIR -I rtl --top fv_queue -G UQ_ENTRIES=12 rtl/tk_pkg.sv rtl/tk_uop_queue.sv fv_queue.sv
prep -top fv_queue

[files]
rtl/tk_pkg.sv ../../rtl/tk_pkg.sv
rtl/tk_assert.svh ../../rtl/tk_assert.svh
rtl/tk_uop_queue.sv ../../rtl/tk_uop_queue.sv
fv_queue.sv fv_queue.sv
