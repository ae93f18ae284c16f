`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_csr
  import eul_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       answer_i,
    input logic       error_i,
    input logic       setup_i,
    input logic       bdt_access_i,
    input logic       tables_ready_i,
    input logic       pending_i,
    input logic       copying_i,
    input logic       others_done_i,
    input logic       bdt_done_i,
    // spy and playback
    input spy_state_e spy_state_i,
    input logic       spy_arm_i,
    input logic       spy_disarm_i,
    input logic       spy_clearing_i,
    input logic       refused_i,
    input logic       spy_locked_i,
    input logic       spy_window_i,
    input logic       spy_ctrl_write_i,
    input logic       spy_arm_set_i,
    input logic       spy_disarm_set_i,
    input logic       spy_count_bad_i,
    input logic       spy_done_i,
    input logic       spy_we_i,
    input logic       spy_part_i,
    input logic       spy_side_i
);

  `EUL_COVER(BdtErrorWhilePending, answer_i && error_i && bdt_access_i && pending_i)

  // eul_csr holds a table access back until every clear after reset is over
  `EUL_COVER(BdtAccessInClear, setup_i && bdt_access_i && !tables_ready_i)

  // the copies of the tables end in either order
  `EUL_COVER(CopyWaitsForBdt, copying_i && others_done_i && !bdt_done_i)
  `EUL_COVER(CopyBdtFirst, copying_i && bdt_done_i && !others_done_i)

  // the buffer counts as armed from the arm pulse on
  logic spy_armed;
  logic spy_running;

  assign spy_armed   = spy_arm_i || spy_state_i == SpyArmed;
  assign spy_running = spy_state_i == SpyRunning;

  // refusals, decided in the setup cycle
  `EUL_COVER(SpyCtrlRefusedArmed, setup_i && spy_locked_i && spy_armed)
  `EUL_COVER(SpyCtrlRefusedRunning, setup_i && spy_locked_i && spy_running)
  `EUL_COVER(SpyWindowRefusedArmed, setup_i && spy_window_i && refused_i && spy_armed)
  `EUL_COVER(SpyWindowRefusedRunning, setup_i && spy_window_i && refused_i && spy_running)
  `EUL_COVER(SpyArmAndDisarm, setup_i && spy_ctrl_write_i && spy_arm_set_i && spy_disarm_set_i)
  `EUL_COVER(SpyArmInClear, setup_i && spy_ctrl_write_i && spy_arm_set_i && spy_clearing_i)
  `EUL_COVER(SpyCountRefused, setup_i && spy_count_bad_i)

  // window accesses
  `EUL_COVER(SpyWordRead, spy_done_i && !spy_part_i && !spy_side_i && !spy_we_i)
  `EUL_COVER(SpyWordWrite, spy_done_i && !spy_part_i && !spy_side_i && spy_we_i)
  `EUL_COVER(SpySideRead, spy_done_i && !spy_part_i && spy_side_i && !spy_we_i)
  `EUL_COVER(SpySideWrite, spy_done_i && !spy_part_i && spy_side_i && spy_we_i)
  `EUL_COVER(SpyPartRead, spy_done_i && spy_part_i && !spy_we_i)
  `EUL_COVER(SpyPartWrite, spy_done_i && spy_part_i && spy_we_i)
  `EUL_COVER(SpyWindowInClear, setup_i && spy_window_i && !refused_i && spy_clearing_i)

  // disarm in either busy state
  `EUL_COVER(SpyDisarmArmed, spy_disarm_i && spy_state_i == SpyArmed)
  `EUL_COVER(SpyDisarmRunning, spy_disarm_i && spy_state_i == SpyRunning)

endmodule

bind eul_csr eul_cover_csr u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .answer_i        (pready_o),
    .error_i         (pslverr_o),
    .setup_i         (psel_i && !penable_i),
    .bdt_access_i    (is_bdt_tbl),
    .tables_ready_i  (tables_ready_i),
    .pending_i       (swap_pend),
    .copying_i       (swap_state_q == SwapCopy),
    .others_done_i   (done[2] && done[1]),
    .bdt_done_i      (done[0]),
    .spy_state_i     (spy_status_i.state),
    .spy_arm_i       (spy_ctrl_o.arm),
    .spy_disarm_i    (spy_ctrl_o.disarm),
    .spy_clearing_i  (spy_status_i.clearing),
    .refused_i       (access_err),
    .spy_locked_i    (u_regs.spy_locked),
    .spy_window_i    (is_spy_window),
    .spy_ctrl_write_i(u_regs.is_spy_ctrl && pwrite_i),
    .spy_arm_set_i   (u_regs.spy_arm_set),
    .spy_disarm_set_i(u_regs.spy_disarm_set),
    .spy_count_bad_i (u_regs.is_spy_count && pwrite_i && u_regs.spy_count_bad),
    .spy_done_i      (spy_req_o.req && spy_rsp_i.ack),
    .spy_we_i        (spy_req_o.we),
    .spy_part_i      (spy_req_o.part),
    .spy_side_i      (spy_req_o.word[0])
);
