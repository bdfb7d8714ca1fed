`verilator_config

// The design's own warnings are reported by the design lint, so the testbench lint counts only
// warnings in the testbench and the checkers.
lint_off -file "*rtl/*" -match "*"
