[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_csr_pkg.sv eul_csr_bank.sv eul_csr_regs.sv eul_csr.sv csr_copy.sv --top csr_copy
prep -top csr_copy

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_csr_pkg.sv
rtl/eul_csr_bank.sv
rtl/eul_csr_regs.sv
rtl/eul_csr.sv
dv/formal/csr_copy.sv
