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
pnr_flow = $(MAKE) --no-print-directory -C $(2) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$(PNR_OPENROAD) NUM_CORES=$(PNR_CORES) \
  DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(3)) $(PNR_SETTINGS_$(1)) finish

# EQUIVALENCE
# gatesyn writes the unit's RTL as a reference and eqcheck proves the routed
# netlist against it, with the unit's synthesis stages as hints. The
# arguments are the unit, its work folder and its parameters.
pnr_equiv = tools/equiv.sh $(1) $(2) '$(3)' '$(SYN_CELL_LIBS)' '$(MACRO_MODELS)' $(RTL_SOURCES)
