# hold is repaired once more on the global routes with a wider margin, because detailed
# routing and extraction lower hold slack at the SRAM data pins by about 0.3 ns against
# this estimate
global_route -start_incremental
repair_timing -hold -hold_margin $::env(GFBC_ROUTE_HOLD_MARGIN) \
  -max_buffer_percent $::env(GFBC_HOLD_BUFFER_PERCENT) -verbose

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "detailed placement after hold repair failed: $message"
}
global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_hold.rpt
estimate_parasitics -global_routing
