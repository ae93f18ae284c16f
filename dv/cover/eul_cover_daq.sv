`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_daq (
    input logic clk_i,
    input logic rst_ni,
    input logic tvalid_i,
    input logic tready_i,
    input logic tlast_i,
    input logic score_sign_i,
    input logic head_write_i,
    input logic vtx_found_i
);

  // no beat of the record at the output has been taken yet
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (tvalid_i && tready_i) begin
      first_q <= tlast_i;
    end
  end

  `EUL_COVER(StallFirstBeat, tvalid_i && !tready_i && first_q)
  `EUL_COVER(StallLastBeat, tvalid_i && !tready_i && tlast_i)

  `EUL_COVER(RecordVertexFound, head_write_i && vtx_found_i)

  // the score is the last beat
  `EUL_COVER(RecordScoreNegative, tvalid_i && tready_i && tlast_i && score_sign_i)

endmodule

bind eul_daq eul_cover_daq u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tvalid_i    (m_axis_tvalid_o),
    .tready_i    (m_axis_tready_i),
    .tlast_i     (m_axis_tlast_o),
    .score_sign_i(m_axis_tdata_o[eul_pkg::ScoreW-1]),
    .head_write_i(wr_head),
    .vtx_found_i (hdr_q.vtx.found)
);
