[options]
mode cover
depth 80
vcd off

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -DSYNTHESIS -DCOVER_ORDER -G Records=4 -G Beats=8 -G BusyAt=3 -G Slots=8 eul_pkg.sv eul_ram_1rw.sv eul_daq.sv daq_records.sv --top daq_records
prep -top daq_records
memory_map
opt -fast
techmap
opt -fast

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_ram_1rw.sv
rtl/eul_daq.sv
dv/formal/daq_records.sv
