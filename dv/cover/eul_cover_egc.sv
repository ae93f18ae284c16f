`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_egc
  import eul_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     valid_i,
    input logic    [1:0][NumCols-1:0]               seed_i,
    input logic    [3:2][NumCols-1:0][TowerEtW-1:0] em_i,
    input eg_row_t                                  row_i
);

  localparam int unsigned LastCol = NumCols - 1;
  localparam int unsigned LastRing = NumRings - 1;

  // a seed at column 63 beside an equal tower at column 0 of its ring
  logic [1:0] seam_tie;

  for (genvar p = 0; p < 2; p++) begin : gen_ring
    assign seam_tie[p] = valid_i && seed_i[p][LastCol] && (em_i[2+p][LastCol] == em_i[2+p][0]);
  end

  // candidates in the outer rings
  logic [EgPerRow-1:0] first_ring;
  logic [EgPerRow-1:0] last_ring;

  for (genvar j = 0; j < EgPerRow; j++) begin : gen_cand
    assign first_ring[j] = row_i.hdr.valid && row_i.cand[j].valid && (row_i.cand[j].eta == '0);
    assign last_ring[j] = row_i.hdr.valid && row_i.cand[j].valid &&
        (row_i.cand[j].eta == 5'(LastRing));
  end

  `EUL_COVER(EgSeamTie, |seam_tie)
  `EUL_COVER(EgRingFirst, |first_ring)
  `EUL_COVER(EgRingLast, |last_ring)

endmodule

bind eul_egc eul_cover_egc u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(mid_ctl_q.hdr.valid),
    .seed_i (seed_d),
    .em_i   (em[3:2]),
    .row_i  (row_o)
);
