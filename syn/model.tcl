# Buffer one kept module of a netlist and write its timing model
set platform $::env(FLOW_HOME)/platforms/asap7
set cell $::env(SYN_MODEL)
set models $::env(SYN_OUT)/models

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $cell
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Time the module as it sits between flops of the parent
# The clock must be on the clk port, or the model keeps only the combinational arcs and drops
# the setup and hold checks of the inputs and the clock-to-output arcs. A module without flops
# has no clk port and gets a virtual clock.
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period 2710 $clock_ports
} else {
  create_clock -name clk -period 2710
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Search the preset and clear arcs, as the parent timing does
set sta_preset_clear_arcs_enabled 1

# Repair fanout, slew and load inside the module only.
# A module with a clock is a unit with one instance, so its inputs are buffered here and its model
# presents one buffer per pin, with the tree behind each port inside its checks. Unbuffered, the
# reset and enable ports of a unit reached the parent as single pins of several pF. A module
# without a clock keeps its real input loads, because the parent builds one tree across all its
# instances.
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
if {[llength $clock_ports] > 0} {
  buffer_ports -inputs
}
repair_design -pre_placement

# Write the model and the figures that the parent adds up
write_timing_model -library_name $cell -cell_name $cell $models/$cell.lib
set flops [llength [all_registers -cells]]
set cells [sta::network_leaf_instance_count]
set area 0.0
foreach instance [get_cells *] {
  set area [expr {$area + [get_property [get_property $instance liberty_cell] area]}]
}

# Report the longest path through the module
set_input_delay -clock clk 0 [all_inputs -no_clocks]
set_output_delay -clock clk 0 [all_outputs]
report_checks -path_delay max -fields {fanout cap slew} -digits 1
set channel [open $models/$cell.figures w]
puts $channel "$cell $cells $flops $area"
close $channel
puts "model: $cell cells=$cells flops=$flops area_um2=[format %.1f $area]"
