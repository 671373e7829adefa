# Buffer a synthesized netlist as the stock flow would, then time it
set platform $::env(FLOW_HOME)/platforms/asap7
set out $::env(SYN_OUT)

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}

# Write a block of the model's area with one pin per bit, because OpenROAD links only LEF masters
proc write_model_lef {model area file} {
  set side [expr {0.054 * ceil(sqrt($area) / 0.054)}]
  set names {}
  foreach pin [get_lib_pins -of_objects [get_lib_cells */$model]] {
    dict set names [get_property $pin name] [get_property $pin direction]
  }
  set channel [open $file w]
  puts $channel "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
  puts $channel "MACRO $model\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE $side BY $side ;"
  dict for {name direction} $names {
    # Skip the bus itself, whose bits are listed on their own
    if {![string match {*\[*} $name] && [llength [dict keys $names "$name\\\[*"]] > 0} {
      continue
    }
    puts $channel "  PIN $name\n    DIRECTION [string toupper $direction] ;\n    USE SIGNAL ;"
    puts $channel "    PORT\n      LAYER M4 ;\n        RECT 0 0 0.036 0.036 ;\n    END\n  END $name"
  }
  puts $channel "END $model\n\nEND LIBRARY"
  close $channel
}

# Kept modules timed on their own enter as timing models
set models {}
if {[info exists ::env(SYN_MODELS)]} {
  foreach model $::env(SYN_MODELS) {
    read_liberty $out/models/$model.lib
    set channel [open $out/models/$model.figures]
    lassign [split [string trim [read $channel]]] name cells flops area
    close $channel
    dict set models $model [list $cells $flops $area]
    write_model_lef $model $area $out/models/$model.lef
    read_lef $out/models/$model.lef
  }
}
if {[info exists ::env(SYN_NETLIST)]} {
  read_verilog $::env(SYN_NETLIST)
} else {
  read_verilog $out/netlist.v
}
link_design $::env(SYN_TOP)
read_sdc $::env(SYN_SDC)

# Time the paths from a reset through the clear or preset arc of a flop into the logic after it,
# which OpenSTA skips by default, because a reset asserted alone must reach the flops of the
# other reset domain within the cycle
set sta_preset_clear_arcs_enabled 1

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

# Print the figures for the summary, counting the cells inside every model instance
report_design_area
set cells [sta::network_leaf_instance_count]
set flops [llength [all_registers -cells]]
set area [rsz::design_area]
set area [expr {$area * 1e12}]
dict for {model figures} $models {
  lassign $figures model_cells model_flops model_area
  set instances [get_cells -quiet -filter "ref_name == $model" *]
  set count [llength $instances]
  set model_lib_area [get_property [get_lib_cells */$model] area]
  puts "figure model $model instances=$count cells=$model_cells area=$model_area"
  set cells [expr {$cells + $count * ($model_cells - 1)}]
  set flops [expr {$flops + $count * $model_flops}]
  set area [expr {$area + $count * ($model_area - $model_lib_area)}]
}
puts "figure cells $cells"
puts "figure flops $flops"
puts [format "figure area %.0f" $area]
puts "figure reg2reg [worst_path [all_registers] [all_registers]]"
puts "figure in2reg [worst_path [all_inputs] [all_registers]]"
puts "figure reg2out [worst_path [all_registers] [all_outputs]]"
