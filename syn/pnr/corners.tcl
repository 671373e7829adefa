# Final figures per corner
source [file join [file dirname [info script]] reset_arcs.tcl]
if {![info exists corners_report]} {
  set corners_report 6_corners.rpt
}
set report [open $::env(REPORTS_DIR)/$corners_report w]
puts $report "preset_clear_arcs $::sta_preset_clear_arcs_enabled"

# Write the worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    set path [lindex $paths 0]
    puts $report [format "slack %s %s %.1f %s %s" $corner $check $slack \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# Count the signal nets that connect two or more pins but have no routed wire
set unrouted 0
set signal 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal unrouted $unrouted"
close $report
