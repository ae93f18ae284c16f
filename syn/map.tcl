set out $::env(SYN_DIR)

yosys read_rtlil $out/generic.il

# flops are named after the register they hold, for readable timing reports
yosys rename -wire -suffix _reg {t:$_*DFF*}

# The cells that the platform keeps out of the OpenROAD flow stay out here
# too. DFFHQx4 is left out as well, because DFFHQNx1 with an inverter is
# still smaller, and abc folds most of those inverters into the logic.
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* DFFHQx4*} {
  lappend dont_use -dont_use $cell
}

# map onto the slow-corner cells for the timing run
yosys dfflibmap -liberty $::env(DFF_LIB) {*}$dont_use
set abc_libs {}
foreach lib $::env(CELL_LIBS) {
  lappend abc_libs -liberty $lib
}
yosys abc -D $::env(CLOCK_PS) -script [file dirname [info script]]/abc.script {*}$abc_libs {*}$dont_use
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys opt_clean -purge
yosys write_verilog -noattr -noexpr $out/netlist.v
yosys tee -q -o $out/mapped.json stat -json -hierarchy -top $::env(TOP)
