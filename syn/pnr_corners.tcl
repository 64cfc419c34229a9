# Per-corner timing and power of the routed block, run by ORFS after its final report
proc corner_path {min_max corner} {
  set path_end [lindex [find_timing_paths -path_delay $min_max -corner $corner] 0]
  if {$path_end eq ""} {
    return "none"
  }
  set start [get_full_name [get_property $path_end startpoint]]
  return "$start -> [get_full_name [$path_end pin]]"
}

set filename $::env(REPORTS_DIR)/6_corners.rpt
set out [open $filename w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    puts $out "$corner ${check}_ws [sta::worst_slack -$min_max -corner $corner]"
    puts $out "$corner ${check}_tns [sta::total_negative_slack -$min_max -corner $corner]"
    puts $out "$corner ${check}_path [corner_path $min_max $corner]"
  }
}
close $out

foreach corner $::env(CORNERS) {
  set out [open $filename a]
  puts $out "$corner power"
  close $out
  report_power -corner $corner >> $filename
}
