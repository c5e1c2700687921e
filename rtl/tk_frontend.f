+incdir+.
tk_pkg.sv
tk_isa_pkg.sv
tk_ram_1p.sv
tk_clock_gate.sv
tk_regs.sv
tk_ftq_xlate.sv
tk_ftq_present.sv
tk_ftq_resync.sv
tk_ftq.sv
tk_icache_arrays.sv
tk_icache_state.sv
tk_icache_miss.sv
tk_icache_snoop.sv
tk_icache_lookup.sv
tk_icache_redo.sv
tk_icache_window.sv
tk_icache_fence.sv
tk_icache_issue.sv
tk_icache_outcome.sv
tk_icache.sv
tk_aligner_ring.sv
tk_aligner_fetch_buffer.sv
tk_aligner_boundary.sv
tk_aligner_stage.sv
tk_aligner_inst_queue.sv
tk_aligner.sv
tk_decode_slot.sv
tk_decoder.sv
tk_uop_queue.sv
tk_uop_cache_serve.sv
tk_uop_cache_plan.sv
tk_uop_cache_tags.sv
tk_uop_cache_inflight.sv
tk_uop_cache_start.sv
tk_uop_cache_buffer.sv
tk_uop_cache_build.sv
tk_uop_cache_filter.sv
tk_uop_cache_packer.sv
tk_uop_cache_data.sv
tk_uop_cache.sv
tk_path_power.sv
tk_path_ctrl.sv
tk_frontend.sv
