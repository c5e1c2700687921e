# SYNTHESIS LINT
# The clock gate and RAM macros stay black boxes: the gate holds the only
# intended latch, and the macro models are not synthesized.
ELAB_BLACKBOXES = tk_clock_gate $(MACROS)
ELAB = gatesyn lint --top $(TOP) --rules chip --no-latches --threads $(JOBS) \
  $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) $(addprefix --ours ,$(MACRO_MODELS)) \
  -F $(RTL_LIST)

# FOUR-STATE SIMULATION
# Takes the same options and C++ harnesses as Verilator.
SIM4_VERILATOR = poppy verilate
