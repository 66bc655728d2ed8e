# Bourget-DSP unit sign-off figures

set signoff_file $::env(REPORTS_DIR)/6_bgt_signoff.rpt
set signoff [open $signoff_file w]
puts "pnr_signoff: writing $signoff_file"

# Count the cells other than fill and decap
set block [ord::get_db_block]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $signoff "cells $cells"
puts $signoff [format "area_um2 %.1f" $area]

# Report the worst slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    if {[catch {sta::worst_slack_scene [sta::find_scene $corner] $delay} slack]} {
      puts $signoff "error ${check}_$corner"
      puts "pnr_signoff: no $check slack at corner $corner: $slack"
      continue
    }
    puts $signoff [format "%s_%s %.3f" $check $corner [expr {$slack * 1e9}]]
  }
}

# Report the worst recovery and removal slack of each corner
# worst_slack folds these checks into setup and hold, so they are taken from
# the asynchronous path group. An unknown group falls back to every path, so
# the check role of the path found is compared as well.
if {!$::sta_recovery_removal_checks_enabled} {
  puts $signoff "error recovery_removal_disabled"
  puts "pnr_signoff: recovery and removal checks are disabled"
}
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay \
      -scenes [sta::find_scene $corner] -group_path_count 1 -sort_by_slack]
    set path [lindex $paths 0]
    if {$path eq "" || [$path check_role] ne $check} {
      puts $signoff "error ${check}_$corner"
      puts "pnr_signoff: no $check check at corner $corner"
      continue
    }
    puts $signoff [format "%s_%s %.3f" $check $corner [expr {[$path slack] * 1e9}]]
    puts "pnr_signoff: worst $check at corner $corner on [get_full_name [$path pin]]"
  }
}

# Count signal nets left without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts $signoff "unrouted_nets $unrouted"
close $signoff
