# Timing repair allowance

# Let the flow's timing repair add buffers up to half the instance count. Each input that
# ends in a flop needs up to ten hold buffers against the 50 ps minimum input delay, and
# the default allowance of 20 percent stops the repair in a unit with many such inputs.
if { [info commands czf_flow_repair_timing] eq "" } {
  rename repair_timing_helper czf_flow_repair_timing
  proc repair_timing_helper { args } {
    czf_flow_repair_timing {*}$args -max_buffer_percent 50
  }
}
