# the runner adds the mutated copy to [files] as eul_muo_gate.sv
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_muo.sv eul_muo_gate.sv muo_equiv.sv --top muo_equiv
prep -top muo_equiv

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_muo.sv
dv/mutants/muo_equiv.sv
