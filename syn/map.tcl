set out $::env(SYN_DIR)

yosys read_rtlil $out/generic.il

# map onto the slow-corner cells for the timing run
yosys dfflibmap -liberty $::env(DFF_LIB)
set abc_libs {}
foreach lib $::env(CELL_LIBS) {
  lappend abc_libs -liberty $lib
}
yosys abc -D $::env(CLOCK_PS) -script [file dirname [info script]]/abc.script {*}$abc_libs
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys opt_clean -purge
yosys write_verilog -noattr -noexpr $out/netlist.v
