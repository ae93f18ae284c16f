`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_jet
  import eul_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            valid_i,
    input logic [NumStCols-1:0]            peak_i,
    input logic [NumStCols-1:0][StEtW+1:0] centre_i,
    input logic [     OccW+2:0]            occ_i
);

  localparam int unsigned LastCol = NumStCols - 1;
  localparam int unsigned LastBin = 15;

  // the bin is the window occupancy over 32, clamped at 15
  `EUL_COVER(JetSeamTie, valid_i && peak_i[LastCol] && (centre_i[LastCol] == centre_i[0]))
  `EUL_COVER(JetPileupClamp, valid_i && ((occ_i >> 5) > (OccW + 3)'(LastBin)))

endmodule

bind eul_jet eul_cover_jet u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (cen_hdr_q.valid),
    .peak_i  (peak),
    .centre_i(cen_mid_q),
    .occ_i   (win_occ_q)
);
