# Slack of a routed block at each corner
#
# laypnr -exit tools/pnr_corners.tcl, with PNR_RESULTS (the flow's results folder of the block)
# and PNR_WC_LIBS and PNR_BC_LIBS (Liberty files of each corner) in the environment.

set results $::env(PNR_RESULTS)

# Read both corners and the routed block
define_corners WC BC
foreach lib $::env(PNR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
align_virtual_clocks -follow

# Count signal nets that the router left without wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "pnr nets: no wire on [$net getName]"
  }
}
puts [format "pnr nets %d with two or more pins, unrouted %d" $nets $unrouted]

# Report the worst setup and hold slack of each corner
foreach corner {WC BC} {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts [format "pnr corner %s setup %.2f hold %.2f" $corner $setup $hold]
}

# Report the worst recovery and removal slack of each corner at the asynchronous reset pins,
# which the setup and hold figures above include. A block without such pins says so.
proc async_slack {ends delay corner} {
  set report [file join $::results async_$delay\_$corner.rpt]
  report_checks -path_delay $delay -to $ends -corner $corner -format end -digits 2 > $report
  set channel [open $report r]
  set text [read $channel]
  close $channel
  file delete $report
  if {![regexp -line {^\S+/\S+\s+\(\S+\)\s+-?[0-9.]+\s+-?[0-9.]+\s+(-?[0-9.]+)\s+\((MET|VIOLATED)\)} \
      $text -> slack]} {
    puts "pnr async: no $delay check found at $corner"
    exit 1
  }
  return $slack
}
set async_pins [all_registers -async_pins]
if {[llength $async_pins] == 0} {
  puts "pnr async: no asynchronous reset pins"
} else {
  foreach corner {WC BC} {
    set recovery [async_slack $async_pins max $corner]
    set removal [async_slack $async_pins min $corner]
    puts [format "pnr async %s pins %d recovery %.2f removal %.2f" $corner [llength $async_pins] \
      $recovery $removal]
  }
}
