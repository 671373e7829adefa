# Buffer a synthesized netlist as the stock flow would, then time it
set platform $::env(FLOW_HOME)/platforms/asap7
set out $::env(SYN_OUT)

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)
source $platform/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Give the resizer rows to place its buffers in
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t

# Buffer ports and high-fanout nets.
# The netlist is not placed, so wires count as zero length and only fanout, slew and load are repaired.
buffer_ports
repair_design -pre_placement

# Return the worst setup slack and its end points between two pin sets
proc worst_path {from to} {
  set paths [find_timing_paths -from $from -to $to -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none - -"
  }
  # Take the worst of the path groups (clk, asynchronous)
  set path [lindex $paths 0]
  foreach candidate $paths {
    if {[get_property $candidate slack] < [get_property $path slack]} {
      set path $candidate
    }
  }
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [format "%.1f %s %s" [get_property $path slack] $start $end]
}

# Report the worst paths of each kind
puts "repair: register to register"
report_checks -path_delay max -from [all_registers] -to [all_registers] -fields {fanout cap slew} -digits 1
puts "repair: input to register"
report_checks -path_delay max -from [all_inputs] -to [all_registers] -fields {fanout cap slew} -digits 1
puts "repair: register to output"
report_checks -path_delay max -from [all_registers] -to [all_outputs] -fields {fanout cap slew} -digits 1
report_tns -digits 1

# Print the figures for the summary
report_design_area
puts "figure cells [sta::network_leaf_instance_count]"
puts "figure flops [llength [all_registers -cells]]"
puts "figure reg2reg [worst_path [all_registers] [all_registers]]"
puts "figure in2reg [worst_path [all_inputs] [all_registers]]"
puts "figure reg2out [worst_path [all_registers] [all_outputs]]"
