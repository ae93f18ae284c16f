+incdir+rtl
rtl/eul_pkg.sv
rtl/eul_rst_sync.sv
rtl/eul_ram_1r1w.sv
rtl/eul_ram_1rw.sv
// eul_lnk
rtl/eul_lnk_pkg.sv
rtl/eul_lnk_time.sv
rtl/eul_lnk_lane.sv
rtl/eul_lnk.sv
// eul_spy
rtl/eul_spy.sv
// eul_cal
rtl/eul_cal_tbl.sv
rtl/eul_cal.sv
// eul_egc
rtl/eul_egc_blk.sv
rtl/eul_egc.sv
// eul_jet
rtl/eul_jet.sv
// eul_sum
rtl/eul_sum_pkg.sv
rtl/eul_sum_dot.sv
rtl/eul_sum_ht.sv
rtl/eul_sum.sv
// eul_tau
rtl/eul_tau.sv
// eul_muo
rtl/eul_muo.sv
// eul_srt
rtl/eul_srt_row.sv
rtl/eul_srt_merge.sv
rtl/eul_srt_final.sv
rtl/eul_srt.sv
// eul_trk
rtl/eul_trk_vtx.sv
rtl/eul_trk.sv
// eul_gdl
rtl/eul_gdl_pkg.sv
rtl/eul_gdl_trig_pkg.sv
rtl/eul_gdl_tbl.sv
rtl/eul_gdl_word.sv
rtl/eul_gdl_pair.sv
rtl/eul_gdl_eng.sv
rtl/eul_gdl_algo.sv
rtl/eul_gdl.sv
rtl/eul_bdt.sv
// eul_tcs
rtl/eul_tcs_rules.sv
rtl/eul_tcs_rate.sv
rtl/eul_tcs.sv
// eul_daq
rtl/eul_daq.sv
// eul_csr
rtl/eul_csr_pkg.sv
rtl/eul_csr_bank.sv
rtl/eul_csr_regs.sv
rtl/eul_csr.sv
rtl/eul_top.sv
