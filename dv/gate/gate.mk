# GATE-LEVEL TESTS
# The netlist of `make synth` runs in the four-state simulator on the kit's
# cell models with timing off, so every flop and RAM row starts unknown. The
# RAM macros run on their own models, as in the RTL tests.
GATE_NETLIST = $(SYN_DIR)/$(TOP).v
GATE_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_BUILD = $(BUILD)/gate
GATE_HARNESS = $(GATE_BUILD)/tk_harness
GATE_KERNEL = crc32
GATE_TIMEOUT = 3600

.PHONY: gate gate-reset gate-kernel
gate: gate-reset gate-kernel

$(GATE_NETLIST):
	@echo "$@ is missing: run make synth first" >&2
	@exit 1

gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)
	$(SIM4_RUN) +incdir+rtl rtl/tk_pkg.sv rtl/tk_isa_pkg.sv $(GATE_CELLS) $(MACRO_MODELS) \
		dv/models/tk_ram_upset_stub.c $(GATE_NETLIST) dv/gate/tk_gate_reset_tb.sv \
		--top tk_gate_reset_tb 2>&1 | tee $(GATE_BUILD)/reset.log

# The top-level harness is built on the netlist instead of the RTL, inside a
# wrapper with the RTL's ports and the harness's class name.
GATE_VFLAGS = $(subst --top-module $(TOP),--top-module tk_gate_frontend --prefix V$(TOP),$(HARNESS_VFLAGS))

$(GATE_HARNESS): $(GATE_NETLIST) dv/gate/tk_gate_frontend.sv $(HARNESS_CXX_SOURCES) $(HARNESS_HEADERS) $(MACRO_MODELS)
	@mkdir -p $(GATE_BUILD)
	$(SIM4_VERILATOR) $(GATE_VFLAGS) $(call VERILATOR_JOBS,$(JOBS)) -Mdir $(GATE_BUILD)/obj +incdir+rtl \
		rtl/tk_pkg.sv rtl/tk_isa_pkg.sv $(GATE_CELLS) $(MACRO_MODELS) $(GATE_NETLIST) \
		dv/gate/tk_gate_frontend.sv $(abspath $(HARNESS_CXX_SOURCES)) \
		> $(GATE_BUILD)/build.log 2>&1 || { tail -40 $(GATE_BUILD)/build.log; exit 1; }
	cp $(GATE_BUILD)/obj/tk_harness $@

gate-kernel: $(GATE_HARNESS) $(call kernel_files,$(GATE_KERNEL))
	timeout $(GATE_TIMEOUT) $(GATE_HARNESS) $(call kernel_inputs,$(GATE_KERNEL)) $(KERNEL_UOC_FLAGS) --no-monitors \
		2>&1 | tee $(GATE_BUILD)/kernel-$(GATE_KERNEL)-uoc.log
