set top $::env(TOP)
set out $::env(SYN_DIR)

# macros are black boxes taken from their liberty views
foreach lib $::env(MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# parameter overrides of the top, for a unit synthesized on its own
set params {}
if {[info exists ::env(SYN_PARAMS)]} {
  set params $::env(SYN_PARAMS)
}

# A unit can be read flat, as the OpenROAD flow reads it, so that constants
# cross module boundaries. make synth keeps the hierarchy.
set hierarchy --keep-hierarchy
if {[info exists ::env(SYN_FLAT)] && $::env(SYN_FLAT) eq "1"} {
  set hierarchy {}
}

yosys read_slang {*}$hierarchy -DSYNTHESIS -DEUL_ASAP7 -f $::env(FILELIST) --top $top {*}$params
yosys hierarchy -check -top $top
yosys synth -top $top -noabc
yosys tee -q -o $out/stat.json stat -json -hierarchy -top $top

yosys write_rtlil $out/generic.il
