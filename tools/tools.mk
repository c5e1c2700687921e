# SYNTHESIS LINT
# The clock gate and RAM macros stay black boxes: the gate holds the only
# intended latch, and the macro models are not synthesized. The clock gate
# cell is declared by a port list of its own, because gatesyn lint reads no
# cell library.
ELAB_CELLS = dv/models/asap7_icg.sv
ELAB_BLACKBOXES = tk_clock_gate ICGx1_ASAP7_75t_R $(MACROS)
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches --threads $(JOBS) \
  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) $(addprefix --ours ,$(ELAB_CELLS) $(MACRO_MODELS)) \
  -F $(RTL_LIST)

# FOUR-STATE SIMULATION
# Takes the same options and C++ harnesses as Verilator.
SIM4_VERILATOR = poppy verilate

# A testbench of its own runs in poppy's event simulator, with the cells'
# specify blocks off.
SIM4_RUN = poppy sim -nospecify

# SYNTHESIS
# gatesyn runs tools/synth.tcl with the settings of syn/synth.mk. The
# arguments are the top, the output folder and any parameters of the top.
synth_command = SYN_TOP='$(1)' \
  SYN_DIR='$(2)' \
  SYN_PARAMETERS='$(3)' \
  SYN_RTL='$(RTL_SOURCES)' \
  SYN_INCLUDE='$(SYN_INCLUDE)' \
  SYN_SDC='$(SYN_SDC)' \
  SYN_RESET='$(SYN_RESET)' \
  SYN_CELL_LIBS='$(SYN_CELL_LIBS)' \
  SYN_MACRO_LIBS='$(SYN_MACRO_LIBS)' \
  SYN_DONT_USE='$(SYN_DONT_USE)' \
  SYN_MEMORY_MAX_BITS='$(SYN_MEMORY_MAX_BITS)' \
  SYN_PATH_MARGIN='$(SYN_PATH_MARGIN)' \
  SYN_EFFORT='$(SYN_EFFORT)' \
  SYN_THREADS='$(JOBS)' \
  SYN_REPORT_PATHS='$(SYN_REPORT_PATHS)' \
  SYN_REPORT_ENDPOINTS='$(SYN_REPORT_ENDPOINTS)' \
  gatesyn tools/synth.tcl
SYNTH = $(call synth_command,$(TOP),$(SYN_DIR),)

# LAYOUT
# The stock flow runs with laypnr as its OpenROAD. The unit's gatesyn
# netlist is handed in whole, so the flow's own synthesis only copies it.
# The arguments are the unit, its work folder and its netlist.
PNR_OPENROAD = /usr/local/bin/laypnr

# laypnr's tree builder spends skew on timing unless -max_skew bounds it.
# Unbounded, it gave the instruction cache and the micro-op cache data banks
# trees of up to 13 levels with 280 to 340 ps of skew, and every register
# then lay that far from the one that the port delays count from. The flow's
# two default options are kept, although laypnr always does both.
PNR_CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 60
pnr_flow = $(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$(PNR_OPENROAD) NUM_CORES=$(PNR_CORES) CTS_ARGS='$(PNR_CTS_ARGS)' \
  DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(3)) $(PNR_SETTINGS_$(1)) finish

# EQUIVALENCE
# gatesyn writes the unit's RTL as a reference and eqcheck proves the routed
# netlist against it, with the unit's synthesis stages as hints. The
# arguments are the unit, its work folder and its parameters.
pnr_equiv = tools/equiv.sh $(1) $(2) '$(3)' '$(SYN_CELL_LIBS)' '$(MACRO_MODELS)' $(RTL_SOURCES)
