# Reset paths inside one reset domain

# Find the D pins of the flops that each reset port clears or presets through its buffer tree
set block [ord::get_db_block]
set same_reset {}
foreach reset [get_ports -quiet {rst_n rst_dp_n rst_apb_n rst_phase_n}] {
  set name [get_full_name $reset]
  set queue [list [[$block findBTerm $name] getNet]]
  set data_pins {}
  while {[llength $queue] > 0} {
    set net [lindex $queue 0]
    set queue [lrange $queue 1 end]
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        continue
      }
      set inst [$iterm getInst]
      set master [[$inst getMaster] getName]
      if {[string match {BUF*} $master] || [string match {INV*} $master] || [string match {HB*} $master]} {
        foreach output [$inst getITerms] {
          if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
            lappend queue [$output getNet]
          }
        }
      } elseif {[[$iterm getMTerm] getName] in {RESETN SETN}} {
        lappend data_pins [get_full_name [get_pins [$inst getName]/D]]
      } else {
        error "same_reset: $name drives [$inst getName]/[[$iterm getMTerm] getName], not a reset pin"
      }
    }
  }
  dict set same_reset $name $data_pins
}

# Count the failing endpoints whose worst path runs from a reset into a flop that it clears
set report [open $::env(REPORTS_DIR)/6_same_reset.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set same 0
    set other 0
    set worst ""
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 100000 \
                    -endpoint_path_count 1 -slack_max 0 -sort_by_slack] {
      set start [get_full_name [get_property $path startpoint]]
      set end [get_full_name [get_property $path endpoint]]
      if {[dict exists $same_reset $start] && $end in [dict get $same_reset $start]} {
        incr same
        if {$worst eq ""} {
          set worst [format "%.1f %s %s" [get_property $path slack] $start $end]
        }
      } else {
        incr other
      }
    }
    puts $report "failing $corner $check same_reset $same other $other $worst"
  }
}

# Time every other path with those paths set false
dict for {name data_pins} $same_reset {
  if {[llength $data_pins] > 0} {
    set_false_path -from [get_ports $name] -to [lmap pin $data_pins {sta::find_pin $pin}]
  }
}
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 -sort_by_slack] 0]
    puts $report [format "other %s %s %.1f %s %s" $corner $check [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}
close $report
