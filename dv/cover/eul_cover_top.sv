`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_top
  import eul_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       swap_i,
    input logic [3:0] records_i
);

  // a swap applied at a marker while the derandomizer holds six records
  `EUL_COVER(MarkerSwapBusy, swap_i && (records_i == 4'(BusyRecords)))

endmodule

bind eul_top eul_cover_top u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .swap_i   (u_tcs.swap_apply),
    .records_i(records)
);
