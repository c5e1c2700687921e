# ALIGNER UNIT TESTBENCH
ALIGNER_BUILD = $(BUILD)/aligner
ALIGNER_PACKAGES := rtl/tk_pkg.sv rtl/tk_isa_pkg.sv
ALIGNER_TOP := dv/aligner/tb_aligner.sv
ALIGNER_CXX := dv/aligner/tb_aligner.cc dv/model/tk_model.cc

# Submodules of the aligner are found by module name in rtl/
ALIGNER_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
	--top-module tb_aligner +incdir+rtl -y rtl

.PHONY: test-aligner

test-aligner: $(ALIGNER_BUILD)/Vtb_aligner
	$(ALIGNER_BUILD)/Vtb_aligner --seed $(SEED) $(call coverage_file,$(ALIGNER_BUILD)/coverage.dat)

$(ALIGNER_BUILD)/Vtb_aligner: $(ALIGNER_PACKAGES) $(ALIGNER_TOP) $(ALIGNER_CXX) dv/model/tk_model.h dv/common/testbench.h \
		$(wildcard rtl/tk_aligner*.sv rtl/*.svh)
	@mkdir -p $(ALIGNER_BUILD)
	$(VERILATOR) $(ALIGNER_FLAGS) $(call VERILATOR_JOBS,$(or $(JOBS),1)) -Mdir $(ALIGNER_BUILD) -o Vtb_aligner \
		-CFLAGS "-std=c++17 -I$(abspath dv/model)" $(UNIT_VERILATOR_CXX) \
		$(ALIGNER_PACKAGES) $(ALIGNER_TOP) $(abspath $(ALIGNER_CXX))
