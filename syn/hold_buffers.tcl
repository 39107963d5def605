# A flop fed straight from a port needs hold buffers, because the port's minimum delay is taken
# from the ideal clock edge and the flop's clock comes through the tree. The flow stops hold
# repair at 20% of the instances, which the control network passes with 431 such flops, so
# the limit is raised to the instance count.
if { [info procs flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper { args } {
    flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
