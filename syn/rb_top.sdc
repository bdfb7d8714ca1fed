# Runner-BDM timing constraints (times in ps)

set clock_period 2780
set clock_port clk

# Define the clock
create_clock -name clk -period $clock_period [get_ports $clock_port]

# Time the ports against a virtual clock of the same period. The layout gives it the latency of
# the clock tree, so that a port is timed as if a register on the same tree drives or reads it.
# Port delays on the real clock would count from the clock pin before the tree and break hold on
# every input once the tree is built.
create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [all_clocks]

# Constrain data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk_port -max 900 $data_inputs
set_input_delay -clock clk_port -min 50 $data_inputs
set_output_delay -clock clk_port -max 900 [all_outputs]
set_output_delay -clock clk_port -min 50 [all_outputs]

# Leave the reset input untimed only where it enters the reset synchronizer. In the complete
# design it is asynchronous, and only the synchronizer's flops see it. A unit laid out alone has
# no synchronizer, and its rst_n carries the synchronizer's output, which is released on the
# clock, so it keeps the port delays above and every flop behind it gets recovery and removal
# checks.
if {[llength [get_cells -quiet -hierarchical *u_rst_sync*]] > 0} {
  puts "sdc: reset input enters the synchronizer, not timed"
  set_false_path -from [get_ports rst_n]
} else {
  puts "sdc: reset input timed as a synchronous input"
}
