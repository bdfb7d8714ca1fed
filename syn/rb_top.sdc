# Runner-BDM timing constraints (times in ps)

set clock_period 2780
set clock_port clk

# Define the clock
create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks clk]

# Constrain data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max 900 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 900 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# The reset input is asynchronous and released through the synchronizer, so its
# path into the synchronizer flops is not timed.
set_false_path -from [get_ports rst_n]
