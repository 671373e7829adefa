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
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
