`verilator_config

lint_off -rule UNUSEDPARAM -file "*rtl/tk_pkg.sv" // constants serve every unit, the testbench and the register header
lint_off -rule UNUSEDPARAM -file "*rtl/tk_isa_pkg.sv" // encodings serve the decoder and the reference model alike
lint_off -file "*dv/models/*" // macro simulation models are testbench code, not shipped RTL
lint_off -rule SYNCASYNCNET -file "*rtl/*" -match "*rst_ni*" // every external ready is ANDed with the reset, so no port accepts during reset
