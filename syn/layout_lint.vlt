`verilator_config

// the layout tops read the whole file list, so the packages of the other units come in unused
lint_off -rule UNUSEDPARAM -file "*/eul_csr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/eul_gdl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/eul_gdl_trig_pkg.sv"

// eul_lnk does not read the inputs of the lanes that a reduced build leaves out
lint_off -rule UNUSEDSIGNAL -file "*/eul_lnk.sv" -match "*Bits of signal are not used: '*_i'*"
