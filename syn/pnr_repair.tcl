# Bourget-DSP repair hooks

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

# Leave the reset release untimed before placement
# Until then rst_n is one unbuffered net to every reset pin, so it fails
# recovery, and the floorplan's setup repair would spend its passes on those
# pins, which it cannot mend, instead of on the data paths.
# Global placement buffers the net in its repair_design, and every stage
# from there on times the checks again.
set placed 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[$inst isPlaced]} {
    set placed 1
    break
  }
}
if {!$placed} {
  set ::sta_recovery_removal_checks_enabled 0
  puts "pnr_repair: recovery and removal are not checked before placement"
}
