# Unit layout constraints for ASAP7 (times in ps)
set clk_period 2710
create_clock -name clk -period $clk_period [get_ports clk]

# Neighbour clock tree
# A neighbouring unit launches and captures on its own clock tree, which the ports cannot see,
# because the real clock is propagated only inside this unit. Every port delay therefore adds
# 100 ps for that tree (three buffer levels of about 30 ps at the fast corner, as in the unit
# trees). Without it every input would be launched at the ideal edge, ahead of the whole tree of
# this unit, and hold repair would delay every input by the tree latency.
set clock_tree 100

# A unit input is driven by logic of its neighbour after a flop, and a unit output feeds logic of
# its neighbour before a flop. Each side gets a fifth of the cycle (540 ps) at the slow corner,
# the budget of the synthesis runs.
set input_max [expr {$clock_tree + 540}]
set output_max [expr {540 - $clock_tree}]

# The earliest input is a neighbour flop with no logic after it.
set input_min $clock_tree

# An output must stay stable for the hold time of the receiving flop at the fast corner (under
# 10 ps in the ASAP7 FF library) plus 40 ps of clock skew between units.
set output_min [expr {-50 - $clock_tree}]

# A unit reset is driven straight from a synchronizer flop of the top, so it arrives at the
# neighbour clock tree plus the clock-to-Q of that flop and its output inverter (98 ps at the
# slow corner, rounded up), not at the data budget.
set reset_max [expr {$clock_tree + 100}]
set resets [get_ports -quiet {rst_n rst_dp_n rst_apb_n rst_phase_n}]

# Ports
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs
if {[llength $resets] > 0} {
  set_input_delay -clock clk -max $reset_max $resets
}
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Same-domain reset paths
# A path from a reset port through the clear arc of a flop into a flop that the same reset
# clears is not a real path, because the end flop is held in reset by the same tree at the
# capture edge. Only the assertion (the falling edge of the port) is cut, and only into the D pins
# of the flops that the port reaches through buffers and inverters. Recovery and removal, the
# release, and paths into flops of another reset or without reset stay timed.
foreach reset $resets {
  set queue [list [[[ord::get_db_block] findBTerm [get_full_name $reset]] getNet]]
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
        lappend data_pins [get_pins [$inst getName]/D]
      }
    }
  }
  if {[llength $data_pins] > 0} {
    set_false_path -fall_from $reset -to $data_pins
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]
