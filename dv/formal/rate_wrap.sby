[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_ram_1r1w.sv eul_tcs_rate.sv rate_wrap.sv --top rate_wrap
prep -top rate_wrap

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_ram_1r1w.sv
rtl/eul_tcs_rate.sv
dv/formal/rate_wrap.sv
