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

# Check the reset release
# The rst_n port reaches only the synchronizer, whose paths the SDC makes
# false, but the synchronized reset is launched on clk and timed into every
# reset flop. Recovery and removal are on by default, and they are set here
# because the figures below depend on them.
set sta_recovery_removal_checks_enabled 1

# Find the worst path of a check
# worst_slack counts recovery as setup and removal as hold, so the worst path
# of each path group is taken and its check role decides which figure it
# belongs to. The slack in ns and the endpoint are returned, because path
# ends are freed by the next search.
proc worst_check {delay asynchronous} {
  set worst {}
  foreach path [find_timing_paths -path_delay $delay -group_path_count 1 -sort_by_slack] {
    set role [$path check_role]
    if {($role in {recovery removal}) != $asynchronous} {
      continue
    }
    set slack [sta::time_sta_ui [$path slack]]
    if {$worst eq {} || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_full_name [$path pin]]]
    }
  }
  return $worst
}

# Report the reset release
# Only the slow library is read, so removal is also checked at the slow
# corner. The fast corner, where removal is tightest, is left to make pnr.
proc report_reset_release {stage} {
  set found 0
  foreach {check delay} {recovery max removal min} {
    set worst [worst_check $delay 1]
    if {$worst eq {}} {
      puts "timing: no $check check $stage"
      continue
    }
    incr found
    puts [format "timing: worst %s slack %.3f ns at the slow corner %s, %s" $check [lindex $worst 0] $stage [lindex $worst 1]]
  }
  return $found
}

# Count cells
set cells [get_cells -hierarchical -filter is_hierarchical==0 *]
set cell_count [llength $cells]
set flop_count [llength [all_registers -cells]]
puts "timing: $cell_count cells, $flop_count of them registers"

# Report the worst setup path of the netlists as mapped
set worst [lindex [worst_check max 0] 0]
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
set worst [lindex [worst_check max 0] 0]
puts [format "timing: worst setup slack %.3f ns at the slow corner" $worst]
report_tns -digits 3
report_checks -path_delay max -digits 3 -fields {fanout cap slew}
report_reset_release "after the fanout-$max_fanout buffering"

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
set endpoint_count 0
foreach path $paths {
  if {[$path check_role] in {recovery removal}} {
    continue
  }
  incr endpoint_count
  set pin [$path pin]
  set slack [$path slack]
  set unit [unit_of [get_full_name $pin]]
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
    dict set unit_pin $unit $pin
  }
}
puts "timing: $endpoint_count endpoints"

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

# Buffer the synchronized reset
# The pass above can leave nets of the unplaced netlist over the limit, the
# synchronized reset among them. The resizer's pre-placement mode builds
# those trees as well. It runs after the setup figures above, so they show
# the fanout buffering alone.
set cell_count_buffered [llength [get_cells -hierarchical -filter is_hierarchical==0 *]]
repair_design -pre_placement
set buffer_count [expr {[llength [get_cells -hierarchical -filter is_hierarchical==0 *]] - $cell_count_buffered}]
puts "timing: $buffer_count more buffers from the pre-placement repair"

set reset_checks [report_reset_release "after the pre-placement repair"]
report_checks -path_delay min_max -path_group asynchronous -digits 3 -fields {fanout cap slew}

if {$cell_count == 0} {
  puts "timing: empty netlist"
  exit 1
}
if {$reset_checks != 2} {
  puts "timing: the reset release was not timed"
  exit 1
}
