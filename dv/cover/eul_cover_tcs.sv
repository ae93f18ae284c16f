`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_tcs
  import eul_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                marker_i,
    input logic                resync_i,
    input logic                trig_en_i,
    input logic                decide_i,
    input logic                wanted_i,
    input logic [NumRules-1:0] broken_i
);

  // a resync taken while the orbit runs with triggers enabled
  `EUL_COVER(ResyncMidOrbit, resync_i && !marker_i && trig_en_i)

  // a wanted accept refused by each rule
  `EUL_COVER(RuleVeto0, decide_i && wanted_i && broken_i[0])
  `EUL_COVER(RuleVeto1, decide_i && wanted_i && broken_i[1])
  `EUL_COVER(RuleVeto2, decide_i && wanted_i && broken_i[2])
  `EUL_COVER(RuleVeto3, decide_i && wanted_i && broken_i[3])

endmodule

bind eul_tcs eul_cover_tcs u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .marker_i (marker_apply),
    .resync_i (resync_apply),
    .trig_en_i(trig_en_q),
    .decide_i (decide),
    .wanted_i (wanted),
    .broken_i (u_rules.broken_q)
);
