[tasks]
safe
cover

[options]
safe: mode bmc
cover: mode cover
safe: depth 19
cover: depth 17
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I rtl --top fv_inclusion -G UC_SETS_P=4 -G UC_WAYS_P=2 -G FTQ_ENTRIES=2 rtl/tk_pkg.sv rtl/tk_ram_1p.sv rtl/tk_clock_gate.sv fv_icg.sv rtl/tk_uop_cache_serve.sv rtl/tk_uop_cache_plan.sv rtl/tk_uop_cache_tags.sv rtl/tk_uop_cache_inflight.sv rtl/tk_uop_cache_start.sv rtl/tk_uop_cache_buffer.sv rtl/tk_uop_cache_build.sv rtl/tk_uop_cache_filter.sv rtl/tk_uop_cache_packer.sv rtl/tk_uop_cache_data.sv rtl/tk_uop_cache.sv fv_inclusion.sv
cutpoint fv_inclusion/w:u_uop_cache.u_data.*_o fv_inclusion/w:u_uop_cache.u_filter.*_o
prep -top fv_inclusion

[files]
rtl/tk_pkg.sv ../../rtl/tk_pkg.sv
rtl/tk_assert.svh ../../rtl/tk_assert.svh
rtl/tk_ram_1p.sv ../../rtl/tk_ram_1p.sv
rtl/tk_clock_gate.sv ../../rtl/tk_clock_gate.sv
rtl/tk_uop_cache_serve.sv ../../rtl/tk_uop_cache_serve.sv
rtl/tk_uop_cache_plan.sv ../../rtl/tk_uop_cache_plan.sv
rtl/tk_uop_cache_tags.sv ../../rtl/tk_uop_cache_tags.sv
rtl/tk_uop_cache_inflight.sv ../../rtl/tk_uop_cache_inflight.sv
rtl/tk_uop_cache_start.sv ../../rtl/tk_uop_cache_start.sv
rtl/tk_uop_cache_buffer.sv ../../rtl/tk_uop_cache_buffer.sv
rtl/tk_uop_cache_build.sv ../../rtl/tk_uop_cache_build.sv
rtl/tk_uop_cache_filter.sv ../../rtl/tk_uop_cache_filter.sv
rtl/tk_uop_cache_packer.sv ../../rtl/tk_uop_cache_packer.sv
rtl/tk_uop_cache_data.sv ../../rtl/tk_uop_cache_data.sv
rtl/tk_uop_cache.sv ../../rtl/tk_uop_cache.sv
fv_icg.sv fv_icg.sv
fv_inclusion.sv fv_inclusion.sv
