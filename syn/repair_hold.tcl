# Timing repair with a larger buffer allowance
#
# Every input that a flip-flop captures directly needs hold buffers for the
# whole clock insertion delay, because the ports keep their 50 ps minimum
# delay against the ideal clock. On a wide block that takes more buffers than
# the default allowance of 20 % of the instances, so the repair after clock
# tree synthesis and after global routing may insert up to
# ORB_HOLD_BUFFER_PERCENT.
if { [info commands orb_flow_repair_timing_helper] == "" } {
  rename repair_timing_helper orb_flow_repair_timing_helper
  proc repair_timing_helper { args } {
    orb_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(ORB_HOLD_BUFFER_PERCENT)
  }
}
