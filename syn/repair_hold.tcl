# Hold repair puts a delay on each input-to-register path of the register
# banks (sd_regs has some 2,900 flops loaded from the APB write data), which
# is more than the resizer's default limit of 20 % new buffers.
if {[info procs flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper { args } {
    flow_repair_timing_helper -max_buffer_percent 60 {*}$args
  }
}
