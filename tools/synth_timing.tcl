# Timing of the synthesized netlist with laypnr
#
# Run as: laypnr -exit tools/synth_timing.tcl, with SYN_TOP, SYN_NETLIST, SYN_SDC, SYN_OUT_DIR,
# SYN_LIB_FILES, SYN_LEF_FILES, SYN_RC_TCL and SYN_DONT_USE in the environment.

set top $env(SYN_TOP)
set out_dir $env(SYN_OUT_DIR)
file mkdir $out_dir

# Read technology, cells and netlist
foreach lef $env(SYN_LEF_FILES) {
  read_lef $lef
}
foreach lib $env(SYN_LIB_FILES) {
  read_liberty $lib
}
read_verilog $env(SYN_NETLIST)
link_design $top
read_sdc $env(SYN_SDC)
source $env(SYN_RC_TCL)
set_dont_use $env(SYN_DONT_USE)

# Buffer the wide nets as layout will, so that fan-out alone does not set the slack
puts "timing: buffering wide nets of $top"
repair_design -pre_placement

# Time data pins and outputs only, because the reset tree is not yet built
set data_ends [concat [all_registers -data_pins] [all_outputs]]
puts "timing: setup at the slow corner"
report_worst_slack -max -digits 1 > $out_dir/timing_wns.txt
report_checks -path_delay max -path_group clk -format slack_only -digits 1 >> $out_dir/timing_wns.txt
report_tns -digits 1 >> $out_dir/timing_wns.txt
report_checks -path_delay max -path_group clk -to $data_ends -group_path_count 20000 \
  -endpoint_path_count 1 -sort_by_slack -format end -digits 1 > $out_dir/timing_ends.txt
report_checks -path_delay max -path_group clk -to $data_ends -group_path_count 3000 \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout} -digits 1 > $out_dir/timing_paths.txt
report_failing_paths -format tsv -file $out_dir/timing_failing.tsv
report_design_area > $out_dir/timing_area.txt
puts "timing: reports in $out_dir"
