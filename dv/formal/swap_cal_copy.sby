[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_ram_1r1w.sv eul_cal_tbl.sv swap_schedule.sv swap_cal_copy.sv --top swap_cal_copy
prep -top swap_cal_copy
memory_map
opt -fast

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_ram_1r1w.sv
rtl/eul_cal_tbl.sv
dv/formal/swap_schedule.sv
dv/formal/swap_cal_copy.sv
