# OpenSTA setup check of a synthesized netlist
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Return the worst setup slack between two pin sets
proc worst_slack_between {from to} {
  set paths [find_timing_paths -from $from -to $to -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format %.1f [expr {[[lindex $paths 0] slack] * 1e12}]]
}

# Report the worst paths of each kind
puts "sta: register to register"
report_checks -path_delay max -from [all_registers] -to [all_registers] -fields {fanout cap slew} -digits 1
puts "sta: input to register"
report_checks -path_delay max -from [all_inputs] -to [all_registers] -fields {fanout cap slew} -digits 1
puts "sta: register to output"
report_checks -path_delay max -from [all_registers] -to [all_outputs] -fields {fanout cap slew} -digits 1
report_tns -digits 1
report_worst_slack -max -digits 1
puts "slack reg2reg [worst_slack_between [all_registers] [all_registers]]"
puts "slack in2reg [worst_slack_between [all_inputs] [all_registers]]"
puts "slack reg2out [worst_slack_between [all_registers] [all_outputs]]"
