yosys read_slang -DSYNTHESIS -f $::env(FILELIST) --top $::env(TOP)
yosys hierarchy -check -top $::env(TOP)

# the frontend drives bits that nothing assigns from an x buffer
set rtlil $::env(ELAB_DIR)/design.il
yosys write_rtlil $rtlil
set undriven {}
set module ""
set in_buf 0
set fh [open $rtlil]
while {[gets $fh line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^\s+cell \$buf } $line]} {
    set in_buf 1
    set source ""
  } elseif {$in_buf && [regexp {^\s+connect \\A (.*)$} $line -> value]} {
    set source $value
  } elseif {$in_buf && [regexp {^\s+connect \\Y (.*)$} $line -> value]} {
    if {[string match "*'x*" $source]} {
      lappend undriven "$module $value"
    }
    set in_buf 0
  }
}
close $fh
if {[llength $undriven] > 0} {
  error "undriven signals: [join $undriven {, }]"
}

yosys proc
yosys flatten

# multiply driven nets and combinational loops
yosys check -assert

# no latches anywhere
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$_DLATCH_*} {t:$_DLATCHSR_*}
