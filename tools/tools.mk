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

# SYNTHESIS
# gatesyn runs tools/synth.tcl with the settings of syn/synth.mk.
SYNTH = SYN_TOP='$(TOP)' \
  SYN_DIR='$(SYN_DIR)' \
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
