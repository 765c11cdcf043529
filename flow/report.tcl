# Figures for flow/check.py, after extraction of the routed design

set physical [find_physical_only_masters]
set cells 0
set unrouted 0
set block [ord::get_db_block]

foreach inst [$block getInsts] {
  if { [lsearch -exact $physical [[$inst getMaster] getName]] < 0 } {
    incr cells
  }
}

# Signal nets with two or more pins and no wire
foreach net [$block getNets] {
  if { [$net getSigType] in { POWER GROUND } } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

set stream [open $::env(REPORTS_DIR)/6_lpps.rpt w]
puts $stream "cells $cells"
puts $stream "area [format %.1f [expr { [rsz::design_area] * 1e12 }]]"
puts $stream "unrouted $unrouted"
foreach corner { WC BC } {
  puts $stream "setup $corner [format %.1f [sta::worst_slack -max -corner $corner]]"
  puts $stream "hold $corner [format %.1f [sta::worst_slack -min -corner $corner]]"
}

# Spread of the clock tree, the earliest to the latest arrival at a register
# clock pin, from the rise edge of the latency report
foreach corner { WC BC } {
  set latency_file $::env(REPORTS_DIR)/6_lpps_clock_[string tolower $corner].rpt
  report_clock_latency -clock clk -corner $corner > $latency_file
  set latency_stream [open $latency_file r]
  set latency_text [read $latency_stream]
  close $latency_stream
  if { [regexp {\n\s*(-?[0-9.]+)\s+skew} $latency_text -> spread] } {
    puts $stream "clock spread $corner [format %.1f $spread]"
  }
}

# Constraint gaps in the mode of each corner: a port without a minimum or a
# maximum delay, a register with no clock or two, an untimed endpoint or a
# loop, one warning line each kind
foreach corner { WC BC } {
  set_mode $corner
  set gaps_file $::env(REPORTS_DIR)/6_lpps_gaps_[string tolower $corner].rpt
  check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock -unconstrained_endpoints -loops \
    > $gaps_file
  set gaps_stream [open $gaps_file r]
  set gaps [regexp -all -line {^Warning} [read $gaps_stream]]
  close $gaps_stream
  puts $stream "constraint gaps $corner $gaps"
}
set_mode WC
close $stream

foreach corner { WC BC } {
  set name [string tolower $corner]
  report_checks -path_delay max -corner $corner -group_path_count 5 > $::env(REPORTS_DIR)/6_lpps_setup_$name.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 > $::env(REPORTS_DIR)/6_lpps_hold_$name.rpt
}
