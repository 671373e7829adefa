# Unit timing constraints for ASAP7 (times in ps)
set clk_period 2710
set io_budget 540

create_clock -name clk -period $clk_period [get_ports clk]

# Resets
# The block pins rst_n and presetn reach only the synchronizers, which take them asynchronously,
# so they are not timed. A unit reset is driven straight from a synchronizer flop, so it arrives
# at the clock-to-Q of that flop and its output inverter (98 ps at the slow corner, rounded up),
# not at the data budget.
set reset_arrival 100
if {[llength [get_ports -quiet presetn]] > 0} {
  set_false_path -from [get_ports {rst_n presetn}]
  set resets {}
} else {
  set resets [get_ports -quiet {rst_n rst_dp_n rst_apb_n rst_phase_n}]
}

# Budget a fifth of the cycle on each side of a unit boundary
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_budget $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
if {[llength $resets] > 0} {
  set_input_delay -clock clk -max $reset_arrival $resets
}
set_output_delay -clock clk -max $io_budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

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
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
