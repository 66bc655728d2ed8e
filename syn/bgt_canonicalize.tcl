# Black-box instance parameters

# Drop the parameters of every black-box instance
# read_slang writes each parameter of a black-boxed module onto its
# instances, localparams included, and the timing tools cannot read a
# parameterized instance of a netlist module. The black boxes are mapped by
# their own runs with these same values, so the parameters carry nothing.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  set dump_file $::env(RESULTS_DIR)/bgt_blackbox_cells.il
  foreach module $::env(SYNTH_BLACKBOXES) {
    tee -q -o $dump_file dump t:$module
    set handle [open $dump_file r]
    set names {}
    foreach line [split [read $handle] "\n"] {
      if {[regexp {^\s*parameter\s+\\(\S+)\s} $line -> name]} {
        lappend names $name
      }
    }
    close $handle
    set names [lsort -unique $names]
    foreach name $names {
      setparam -unset $name t:$module
    }
    puts "bgt_canonicalize: $module instances lose [llength $names] parameters"
  }
}
