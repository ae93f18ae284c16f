[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_ram_1r1w.sv eul_tcs_rules.sv eul_tcs_rate.sv eul_tcs.sv tcs_rules.sv --top tcs_rules
prep -top tcs_rules

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_ram_1r1w.sv
rtl/eul_tcs_rules.sv
rtl/eul_tcs_rate.sv
rtl/eul_tcs.sv
dv/formal/tcs_rules.sv
