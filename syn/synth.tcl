set top $::env(TOP)
set out $::env(SYN_DIR)

# macros are black boxes taken from their liberty views
foreach lib $::env(MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

yosys read_slang --keep-hierarchy -DSYNTHESIS -DEUL_ASAP7 -f $::env(FILELIST) --top $top
yosys hierarchy -check -top $top
yosys synth -top $top -noabc
yosys tee -q -o $out/stat.json stat -json -hierarchy -top $top

yosys write_rtlil $out/generic.il
