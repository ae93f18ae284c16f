`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_csr (
    input logic clk_i,
    input logic rst_ni,
    input logic answer_i,
    input logic error_i,
    input logic setup_i,
    input logic bdt_access_i,
    input logic tables_ready_i,
    input logic pending_i,
    input logic copying_i,
    input logic others_done_i,
    input logic bdt_done_i
);

  `EUL_COVER(BdtErrorWhilePending, answer_i && error_i && bdt_access_i && pending_i)

  // eul_csr holds a table access back until every clear after reset is over
  `EUL_COVER(BdtAccessInClear, setup_i && bdt_access_i && !tables_ready_i)

  // the copies of the tables end in either order
  `EUL_COVER(CopyWaitsForBdt, copying_i && others_done_i && !bdt_done_i)
  `EUL_COVER(CopyBdtFirst, copying_i && bdt_done_i && !others_done_i)

endmodule

bind eul_csr eul_cover_csr u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .answer_i      (pready_o),
    .error_i       (pslverr_o),
    .setup_i       (psel_i && !penable_i),
    .bdt_access_i  (is_bdt_tbl),
    .tables_ready_i(tables_ready_i),
    .pending_i     (swap_pend),
    .copying_i     (swap_state_q == SwapCopy),
    .others_done_i ((cal_done_q || cal_copy_done_i) && (gdl_done_q || gdl_copy_done_i)),
    .bdt_done_i    (bdt_done_q || bdt_copy_done_i)
);
