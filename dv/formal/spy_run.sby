[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_ram_1r1w.sv eul_spy.sv spy_run.sv --top spy_run
prep -top spy_run

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_ram_1r1w.sv
rtl/eul_spy.sv
dv/formal/spy_run.sv
