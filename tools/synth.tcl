# Synthesis with gatesyn
#
# Run as: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR
# The environment gives SYN_LIB_FILES (standard cells first, macros last, because the first
# Liberty file sets the time unit), SYN_LEF_FILES, SYN_DONT_USE, SYN_THREADS and SYN_PARAMS
# (parameters of the top as NAME=VALUE, for a block laid out at a reduced size). With SYN_UNITS
# set, logic is still optimised across modules, but the netlist keeps every module and its cells,
# so that they can be counted by unit.

lassign $argv top file_list sdc_file out_dir
if {$out_dir eq ""} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR"
  exit 2
}
file mkdir $out_dir

# Read the file list, and the lists it names with -f
set sources {}
set include_dirs {}
proc read_file_list {file_list} {
  upvar #0 sources sources include_dirs include_dirs
  set list_channel [open $file_list r]
  set lines [split [read $list_channel] "\n"]
  close $list_channel
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        if {[lsearch -exact $include_dirs $dir] < 0} {
          lappend include_dirs $dir
        }
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested
    } else {
      lappend sources $line
    }
  }
}
read_file_list $file_list
puts "synth: $top from [llength $sources] files of $file_list"

# Libraries and technology
set thread_count 4
if {[info exists env(SYN_THREADS)]} {
  set thread_count $env(SYN_THREADS)
}
set_thread_count $thread_count
read_liberty {*}$env(SYN_LIB_FILES)
if {[info exists env(SYN_LEF_FILES)] && $env(SYN_LEF_FILES) ne ""} {
  read_lef {*}$env(SYN_LEF_FILES)
}
if {[info exists env(SYN_DONT_USE)] && $env(SYN_DONT_USE) ne ""} {
  set_dont_use $env(SYN_DONT_USE)
}

# Keep register polarity so that the netlist compares register by register, and keep every
# macro of the text, also one that no logic reads yet
set_design_rules -same_polarity -no_loops -keep_macros

# Read and link the design
set read_options [list -top $top -ignore_assertions]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
if {[info exists env(SYN_PARAMS)]} {
  foreach parameter $env(SYN_PARAMS) {
    puts "synth: parameter $parameter"
    lappend read_options -parameter $parameter
  }
}
read_rtl {*}$read_options $sources
if {[info exists env(SYN_UNITS)] && $env(SYN_UNITS) ne ""} {
  puts "synth: optimizing across units, cells grouped by module"
  set_keep_hierarchy -all -across
}
link_design $top
read_sdc $sdc_file

# Build
puts "synth: synthesizing $top"
synthesize -effort medium -stages $out_dir/stages

# Write the netlist and reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_cell_usage > $out_dir/cells_by_module.txt
report_memories > $out_dir/memories.txt
report_wns -digits 1 > $out_dir/wns.txt
report_tns -digits 1 > $out_dir/tns.txt
report_checks -path_count 200 -format end -digits 1 > $out_dir/ends.txt
report_checks -path_count 200 -digits 1 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_check_types -digits 1 > $out_dir/design_rules.txt
write_register_record $out_dir/registers.tsv
puts "synth: netlist and reports in $out_dir"
