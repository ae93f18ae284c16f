# the runner adds the mutated copy to [files] as eul_bdt_gate.sv
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_gdl_pkg.sv eul_ram_1r1w.sv eul_gdl_tbl.sv eul_gdl_word.sv eul_bdt.sv eul_bdt_gate.sv bdt_equiv.sv --top bdt_equiv
prep -top bdt_equiv
memory_map
opt -fast

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_gdl_pkg.sv
rtl/eul_ram_1r1w.sv
rtl/eul_gdl_tbl.sv
rtl/eul_gdl_word.sv
rtl/eul_bdt.sv
dv/mutants/bdt_equiv.sv
