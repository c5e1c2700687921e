[tasks]
safe
cover

[options]
safe: mode bmc
cover: mode cover
depth 10

[engines]
safe: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I rtl --top fv_fusion rtl/tk_pkg.sv rtl/tk_isa_pkg.sv rtl/tk_decode_slot.sv rtl/tk_decoder.sv fv_fusion.sv
prep -top fv_fusion

[files]
rtl/tk_pkg.sv ../../rtl/tk_pkg.sv
rtl/tk_isa_pkg.sv ../../rtl/tk_isa_pkg.sv
rtl/tk_assert.svh ../../rtl/tk_assert.svh
rtl/tk_decode_slot.sv ../../rtl/tk_decode_slot.sv
rtl/tk_decoder.sv ../../rtl/tk_decoder.sv
fv_fusion.sv fv_fusion.sv
