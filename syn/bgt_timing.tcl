# Slow-corner timing after synthesis

set netlists $::env(BGT_NETLISTS)
set sdc $::env(BGT_SDC)
set liberty $::env(BGT_LIBERTY)
set lefs $::env(BGT_LEFS)
set top $::env(BGT_TOP)
set report_file $::env(BGT_TIMING_REPORT)
set max_fanout $::env(BGT_MAX_FANOUT)

# Load the netlist and constraints
foreach input_file [concat $netlists $lefs [list $sdc $liberty]] {
  if {![file exists $input_file]} {
    puts "timing: missing $input_file"
    exit 1
  }
}
foreach lef $lefs {
  read_lef $lef
}
read_liberty $liberty
foreach netlist $netlists {
  puts "timing: reading $netlist"
  read_verilog $netlist
}
link_design $top
read_sdc $sdc

# Leave the reset pins untimed
# Before placement the synchronized reset is one unbuffered net to every
# flop, so recovery and removal are only meaningful after the reset tree is
# built.
set sta_recovery_removal_checks_enabled 0

# Leave paths from the reset synchronizer untimed
# Its output drives every flop through one unbuffered net until placement.
# Logic that reads the synchronized reset as data would report the slew of
# that net instead of its own delay, so the arcs of the flop are disabled.
set reset_flops [get_cells -hierarchical -filter is_hierarchical==0 *rst_sync_n*]
if {[llength $reset_flops] > 0} {
  set_disable_timing $reset_flops
  puts "timing: paths from [llength $reset_flops] reset synchronizer flops are not timed"
}

# Count cells
set cells [get_cells -hierarchical -filter is_hierarchical==0 *]
set cell_count [llength $cells]
set flop_count [llength [all_registers -cells]]
puts "timing: $cell_count cells, $flop_count of them registers"

# Report the worst setup path of the netlists as mapped
set worst [worst_slack -max]
puts [format "timing: worst setup slack %.3f ns at the slow corner, nets unbuffered" $worst]

# Buffer the high-fanout nets
# Each block is mapped alone, so a net that leaves a block (the slicer error
# reaches several hundred pins in other blocks) stays one unbuffered net until
# placement. The resizer buffers nets above the fanout limit without
# placement, as the floorplan step of the flow would, and the figures below
# are taken after it.
set_max_fanout $max_fanout [current_design]
repair_design
set buffer_count [expr {[llength [get_cells -hierarchical -filter is_hierarchical==0 *]] - $cell_count}]
puts "timing: $buffer_count buffers added on nets above a fanout of $max_fanout"
set worst [worst_slack -max]
puts [format "timing: worst setup slack %.3f ns at the slow corner" $worst]
report_tns -digits 3
report_checks -path_delay max -digits 3 -fields {fanout cap slew}

# Name the unit that holds a pin
# The path runs through generate blocks (g_*) and the pair wrapper down to
# the first unit instance (u_*), with either separator of a flat or a
# hierarchical netlist.
proc unit_of {pin_name} {
  set levels [split [string map {\\ ""} $pin_name] "./"]
  set path {}
  foreach level [lrange $levels 0 end-1] {
    lappend path $level
    if {[string match u_* $level] && $level ne "u_pair"} {
      return [join $path .]
    }
  }
  return "(top)"
}

# Keep the worst endpoint pin of each unit
# Path ends are freed by the next report, so only the pins are kept.
set unit_slack [dict create]
set unit_pin [dict create]
set paths [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
puts "timing: [llength $paths] endpoints"
foreach path $paths {
  set pin [$path pin]
  set slack [$path slack]
  set unit [unit_of [get_full_name $pin]]
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
    dict set unit_pin $unit $pin
  }
}

# Print the worst slack of each unit and write its path
file delete $report_file
puts [format "%-36s %9s  %s" unit "slack/ns" endpoint]
foreach unit [lsort [dict keys $unit_slack]] {
  set pin [dict get $unit_pin $unit]
  set slack [sta::time_sta_ui [dict get $unit_slack $unit]]
  puts [format "%-36s %9.3f  %s" $unit $slack [get_full_name $pin]]
}
foreach unit [lsort [dict keys $unit_slack]] {
  report_checks -path_delay max -to [dict get $unit_pin $unit] -digits 3 -fields {fanout cap slew} >> $report_file
}
puts "timing: worst path of each unit written to $report_file"

if {$cell_count == 0} {
  puts "timing: empty netlist"
  exit 1
}
