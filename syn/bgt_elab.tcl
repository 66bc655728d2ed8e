# Elaboration checks

yosys -import

set file_list $::env(BGT_ELAB_LIST)
set top $::env(BGT_ELAB_TOP)
set summary_file $::env(BGT_ELAB_SUMMARY)
set passed 0
set failed 0

# Count one check and show what it found
proc record {name count detail} {
  global passed failed
  if {$count == 0} {
    puts "PASS  $name"
    incr passed
  } else {
    puts "FAIL  $name ($count found)"
    foreach line [lrange [split [string trim $detail] "\n"] 0 29] {
      puts "      $line"
    }
    incr failed
  }
}

# List the cells of the given types, one per line
proc cells_of_types {types} {
  set patterns {}
  foreach type $types {
    lappend patterns "t:$type"
  }
  return [string trim [tee -q -s result.string select -list {*}$patterns]]
}

# Name each listed cell with its source location
proc with_source {cell_list} {
  set lines {}
  foreach entry [split $cell_list "\n"] {
    set module [lindex [split $entry /] 0]
    set cell [join [lrange [split $entry /] 1 end] /]
    set source ""
    catch {set source [rtlil::get_attr -string $module $cell src]}
    lappend lines "$entry $source"
  }
  return [join $lines "\n"]
}

# Count the lines of a listing
proc line_count {text} {
  if {$text eq ""} {
    return 0
  }
  return [llength [split $text "\n"]]
}

# Elaborate the whole design
puts "elab: reading $file_list"
read_slang -D SYNTHESIS --top $top -F $file_list
hierarchy -check -top $top
yosys proc

set all_cells [line_count [cells_of_types {*}]]
set flop_cells [line_count [cells_of_types {$dff $adff $sdff $dffe $adffe $sdffe $sdffce $aldff $aldffe $dffsr $dffsre}]]
puts "elab: $all_cells cells after proc, $flop_cells of them flip-flop groups"

# Check for latches
set latches [cells_of_types {$dlatch $adlatch $dlatchsr $sr $_DLATCH_* $_DLATCHSR_* $_SR_*}]
record "no latches" [line_count $latches] [with_source $latches]

# Check for memories
# Every register must stay a flop because the flow refuses memories over SYNTH_MEMORY_MAX_BITS.
set memories [cells_of_types {$mem $mem_v2 $memrd $memrd_v2 $memwr $memwr_v2 $meminit $meminit_v2}]
record "no inferred memories" [line_count $memories] [with_source $memories]

# Check drivers and loops
set check_report [tee -q -s result.string check]
if {[regexp {Found and reported (\d+) problems} $check_report -> problems]} {
  set findings [join [regexp -all -inline -line {^(?:Warning: |    ).*$} $check_report] "\n"]
  record "no undriven, multiply driven or looped nets (check)" $problems $findings
} else {
  record "check report parsed" 1 $check_report
}

# Check for combinational loops
set scc_report [tee -q -s result.string scc]
if {[regexp {Found (\d+) SCCs\.} $scc_report -> loops]} {
  set findings [join [regexp -all -inline -line {^Found an SCC: .*$} $scc_report] "\n"]
  record "no combinational loops (scc)" $loops $findings
} else {
  record "scc report parsed" 1 $scc_report
}

# Write the summary
set summary "elab: $passed passed, $failed failed"
puts $summary
set handle [open $summary_file w]
puts $handle $summary
close $handle

if {$failed != 0} {
  exit 1
}
