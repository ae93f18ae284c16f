foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_DIR)/netlist.v
link_design $::env(TOP)
read_sdc [file dirname [info script]]/constraints.sdc

# the reset net is unbuffered before placement, so only data pins are timed
set_false_path -to [get_pins -hierarchical */RESETN]
set_false_path -to [get_pins -hierarchical */SETN]

report_checks -path_delay max -group_path_count 3 -digits 1
report_checks -path_delay min -digits 1
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
