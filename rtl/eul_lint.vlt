`verilator_config

// constants of the shared package that a unit does not use
lint_off -rule UNUSEDPARAM -file "*/eul_pkg.sv"

// the reset is asynchronous in the flops and the disable condition of every concurrent assertion
lint_off -rule SYNCASYNCNET

// a bank copies only the implemented bits of the other bank's words
lint_off -rule UNUSEDSIGNAL -file "*/eul_csr_bank.sv" -match "*copy_words_i*"
