[options]
mode bmc
depth 48

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DCHECK_ORDER eul_pkg.sv eul_ram_1rw.sv eul_daq.sv daq_records.sv --top daq_records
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
