# Timing repair budget
source [file join [file dirname [info script]] reset_arcs.tcl]

# Allow timing repair up to 60% new buffers, against 20% by default. A small unit with many
# ports wired straight to flops needs a hold buffer or two on each of them, and jw_front_est at
# 16 lanes (3,447 cells, 449 hold endpoints) stopped at the default limit during CTS.
rename repair_timing_helper orfs_repair_timing_helper
proc repair_timing_helper { args } {
  orfs_repair_timing_helper -max_buffer_percent 60 {*}$args
}
