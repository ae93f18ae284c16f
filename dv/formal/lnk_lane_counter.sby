[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DCHECK_COUNTER eul_pkg.sv eul_lnk_pkg.sv eul_ram_1r1w.sv eul_lnk_time.sv eul_lnk_lane.sv lnk_lane.sv --top lnk_lane
prep -top lnk_lane

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_lnk_pkg.sv
rtl/eul_ram_1r1w.sv
rtl/eul_lnk_time.sv
rtl/eul_lnk_lane.sv
dv/formal/lnk_lane.sv
