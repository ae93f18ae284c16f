[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS eul_pkg.sv eul_csr_pkg.sv eul_ram_1r1w.sv eul_csr_bank.sv eul_csr_regs.sv eul_csr.sv eul_tcs_rules.sv eul_tcs_rate.sv eul_tcs.sv csr_swap.sv --top csr_swap
prep -top csr_swap

[files]
rtl/eul_assert.svh
rtl/eul_pkg.sv
rtl/eul_csr_pkg.sv
rtl/eul_ram_1r1w.sv
rtl/eul_csr_bank.sv
rtl/eul_csr_regs.sv
rtl/eul_csr.sv
rtl/eul_tcs_rules.sv
rtl/eul_tcs_rate.sv
rtl/eul_tcs.sv
dv/formal/csr_swap.sv
