# Static timing of a synthesized netlist: setup at the slow corner, hold at the fast corner
set netlist $::env(CGF_NETLIST)
set top $::env(CGF_TOP)
set report $::env(CGF_REPORT)

define_corners WC BC
foreach lib $::env(CGF_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(CGF_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $netlist
link_design $top
read_sdc $::env(CGF_SDC)

# Resets are unbuffered before placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

# Slack, start, end and logic levels of a path end. Path objects do not survive the next
# search, so everything is read out at once.
proc path_summary {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  set start_pin [lindex $pins 0]
  if {[llength $pins] > 1 && [get_full_name $start_pin] eq "clk"} {
    set start_pin [lindex $pins 1]
  }
  set levels 0
  foreach pin $pins {
    if {[$pin is_driver] && ![$pin is_top_level_port]} {
      incr levels
    }
  }
  if {![$start_pin is_top_level_port]} {
    incr levels -1
  }
  return [list [sta::format_time [$path_end slack] 1] [get_full_name $start_pin] \
    [get_full_name [$path_end pin]] $levels [sta::format_time [$path_end data_arrival_time] 1]]
}

set flops [llength [all_registers -edge_triggered]]
set macros [llength [get_cells -hierarchical -quiet -filter "is_memory == 1"]]
set cells [llength [get_cells -hierarchical -quiet -filter "is_hierarchical == 0"]]

set worst [path_summary [lindex [find_timing_paths -path_delay max -corner WC] 0]]
set hold [path_summary [lindex [find_timing_paths -path_delay min -corner BC] 0]]
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1
report_checks -path_delay min -corner BC -digits 1
report_tns -digits 1

# Flop to flop. A -from/-to search over every register is very slow on a large netlist,
# so the port budgets are moved out of the way instead, and the worst path left starts and
# ends at a register or macro.
set_input_delay -clock clk -max -1e6 [all_inputs -no_clocks]
set_output_delay -clock clk -max -1e6 [all_outputs]
set internal [path_summary [lindex [find_timing_paths -path_delay max -corner WC] 0]]
report_checks -path_delay max -corner WC -digits 1

set out [open $report w]
puts $out "cells $cells"
puts $out "flops $flops"
puts $out "macros $macros"
foreach {label summary} [list setup $worst reg2reg $internal hold $hold] {
  lassign $summary slack start end levels arrival
  puts $out "${label}_wns $slack"
  puts $out "${label}_path $start -> $end, $levels levels, arrival $arrival"
}
close $out
