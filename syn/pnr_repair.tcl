# Bourget-DSP repair limits

# Lift the hold buffer limit
# The delay lines are register-to-register paths with no logic between, so
# meeting the hold margin puts a buffer on most of them. In the deskew and
# the TX history that is more than the 20 percent of the instances that
# repair_timing inserts by default.
if {[info commands bgt_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper bgt_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    bgt_stock_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
