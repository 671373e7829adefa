# Unit timing constraints for ASAP7 (times in ps)
set clk_period 2710
set io_budget 540

create_clock -name clk -period $clk_period [get_ports clk]

# Treat resets as untimed until the reset tree is built
set reset_ports [get_ports -quiet {rst_n rst_dp_n rst_apb_n rst_phase_n rst_pin_n por_n presetn}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# Budget a fifth of the cycle on each side of a unit boundary
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_budget $data_inputs
set_input_delay -clock clk -min 0 $data_inputs
set_output_delay -clock clk -max $io_budget [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
