# rb_ldpc timing constraints (times in ps)

set clock_period 2780
set clock_port clk

# Define the clock
create_clock -name clk -period $clock_period [get_ports $clock_port]

# Time the ports against a virtual clock of the same period, which layout aligns with the clock
# tree, as for the demodulator
create_clock -name clk_port -period $clock_period
set_clock_uncertainty 50 [all_clocks]

# Constrain data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk_port -max 900 $data_inputs
set_input_delay -clock clk_port -min 50 $data_inputs
set_output_delay -clock clk_port -max 900 [all_outputs]
set_output_delay -clock clk_port -min 50 [all_outputs]

# The reset input is asynchronous and released through the synchronizer, so its path into the
# synchronizer flops is not timed.
set_false_path -from [get_ports rst_n]
