foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_DIR)/netlist.v
link_design $::env(TOP)
read_sdc [file dirname [info script]]/constraints.sdc

# Before placement the reset tree does not exist, so recovery and removal at
# the asynchronous pins are not timed.
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

# A net over the fanout limit gets a buffer tree in placement. Its driver is
# given the load of as many pins as the limit instead of every load, so that
# the unbuffered net does not hide the data paths. The delay of the tree
# itself is not counted.
set fanout_limit 16
set pin_cap 0.6
set_max_fanout $fanout_limit [current_design]
sta::redirect_string_begin
report_check_types -max_fanout -violators
set fanout_report [sta::redirect_string_end]
set capped_nets 0
foreach line [split $fanout_report "\n"] {
  if {[regexp {^(\S+)\s+[0-9.]+\s+([0-9]+)\s+-?[0-9.]+} $line -> driver fanout]} {
    # input ports have no driving cell, so their load costs no delay
    if {[llength [get_ports -quiet $driver]] > 0} {
      continue
    }
    set pin [get_pins -quiet $driver]
    if {[llength $pin] == 0} {
      error "fanout report names $driver, which is neither a pin nor a port"
    }
    set_load -subtract_pin_load [expr {$fanout_limit * $pin_cap}] [get_nets -of_objects $pin]
    incr capped_nets
  }
}

# worst setup path into each unit, one line each in the summary
set summary [open $::env(SYN_DIR)/timing_summary.txt w]
set endpoints [all_registers -edge_triggered -data_pins]
foreach macro [get_cells -hierarchical -quiet -filter "ref_name =~ fake*"] {
  set endpoints [concat $endpoints [get_pins -of_objects $macro -filter "direction == input"]]
}
array set unit_pins {}
foreach pin $endpoints {
  set inst [lindex [split [get_full_name $pin] /] 0]
  lappend unit_pins($inst) $pin
}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  set inst [get_full_name $cell]
  set paths {}
  if {[info exists unit_pins($inst)]} {
    set paths [find_timing_paths -path_delay max -group_path_count 1 -to $unit_pins($inst)]
  }
  if {[llength $paths] == 0} {
    puts $summary "unit $inst [get_property $cell ref_name] none - -"
    continue
  }
  set path [lindex $paths 0]
  puts $summary [format "unit %s %s %.1f %s %s" $inst [get_property $cell ref_name] \
                   [get_property $path slack] [get_full_name [get_property $path startpoint]] \
                   [get_full_name [get_property $path endpoint]]]
}

puts $summary [format "worst setup %.1f" [expr {1e12 * [sta::worst_slack_cmd max]}]]
puts $summary [format "worst hold %.1f" [expr {1e12 * [sta::worst_slack_cmd min]}]]
puts $summary [format "setup tns %.1f" [expr {1e12 * [sta::total_negative_slack_cmd max]}]]
puts $summary "capped nets $capped_nets"
puts $summary "fanout limit $fanout_limit"
close $summary

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
report_checks -path_delay min -digits 1
