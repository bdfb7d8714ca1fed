`verilator_config

// The design's own warnings are reported by the design lint, so the testbench lint counts only
// warnings in the testbench and the checkers.
lint_off -file "*rtl/*" -match "*"

// The timing unit writes its NCO step back 25 clocks after the read, and the checker compares
// the write with the read of that span.
lint_off -rule TICKCOUNT -file "*dv/sva/rb_tim_chk.sv"

// The reset flag starts clear so that the reset property waits for the first reset.
lint_off -rule PROCASSINIT -file "*dv/sva/rb_rec_chk.sv"

// The checkers take a unit's whole interface by bind and check a part of it.
lint_off -rule UNUSEDSIGNAL -file "*dv/sva/rb_dec_chk.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/sva/rb_ing_chk.sv"
