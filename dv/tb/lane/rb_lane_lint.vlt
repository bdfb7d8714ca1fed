`verilator_config

// The lane's outputs to the back end are logged by the monitors bound to its units, so the top
// connects them and reads only the decoder side.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lane/rb_lane_tb.sv"

// Monitors take whole ports and log the fields that the boundary carries.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/lane/rb_lane_*_mon.sv"

// The configuration log samples the reset in its clock to mark each pass.
lint_off -rule SYNCASYNCNET -file "*dv/tb/lane/rb_lane_tb.sv"

// The lane testbench uses a part of the shared package and of the sample source.
lint_off -rule UNUSEDPARAM -file "*dv/tb/rb_tb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/rb_axis_src.sv" -match "*early_first_accept*"
