# A unit laid out alone sees its inputs launched from an ideal clock edge, while its own flops
# sit behind the clock tree, so an input that feeds a flop directly needs hold buffers. A wide
# input bus can then need more than the resizer's default of 20 % new buffers, so the limit is
# raised here for the repairs after CTS and after global routing.
if {[llength [info procs orfs_repair_timing_helper]] == 0} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent 60 {*}$args
  }
}
