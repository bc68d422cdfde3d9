# the flow's own repair after clock tree synthesis is skipped and run here with a higher
# buffer limit, because hold at 0.2 ns needs more buffers than a fifth of the instances
# in register-dense units
repair_timing_helper -max_buffer_percent $::env(GFBC_HOLD_BUFFER_PERCENT)

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "detailed placement after timing repair failed: $message"
}
check_placement -verbose
