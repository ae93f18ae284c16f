`verilator_config

// the layout tops read the whole file list, so the packages of the other units come in unused
lint_off -rule UNUSEDPARAM -file "*/eul_csr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/eul_gdl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/eul_gdl_trig_pkg.sv"

// eul_lnk does not read the inputs of the lanes that a reduced build leaves out
lint_off -rule UNUSEDSIGNAL -file "*/eul_lnk.sv" -match "*not used: 'lane_data_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/eul_lnk.sv" -match "*not used: 'lane_valid_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/eul_lnk.sv" -match "*not used: 'lane_err_clr_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/eul_lnk.sv" -match "*not used: 'play_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/eul_lnk.sv" -match "*not used: 'play_part_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/eul_lnk.sv" -match "*not used: 'play_word_i'*"
