`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_gdl
  import eul_gdl_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       valid_i,
    input cond_type_e kind_i,
    input logic       cond_i,
    input logic       tau_i,
    input logic       iso_a_i,
    input logic       iso_b_i,
    input logic       neg_thr_i
);

  // type 0 is never true
  `EUL_COVER(CondCountHolds, valid_i && (kind_i == CondCount) && cond_i)
  `EUL_COVER(CondSumBitHolds, valid_i && (kind_i == CondSumBit) && cond_i)
  `EUL_COVER(CondTrueHolds, valid_i && (kind_i == CondTrue) && cond_i)

  `EUL_COVER(CondPairHolds, valid_i && (kind_i == CondPair) && cond_i)

  // the list code is one stage ahead of the result
  `EUL_COVER(CondTauHolds, valid_i && (kind_i == CondCount) && $past(tau_i) && cond_i)

  // e/gamma legs with track isolation required
  `EUL_COVER(CondTrkIsoHolds, valid_i && (kind_i == CondCount) && $past(iso_a_i) && cond_i)
  `EUL_COVER(PairTrkIsoHolds, valid_i && (kind_i == CondPair) && $past(iso_a_i || iso_b_i)
             && cond_i)

  // score against its signed threshold
  `EUL_COVER(CondScoreHolds, valid_i && (kind_i == CondScore) && cond_i)
  `EUL_COVER(CondScoreFails, valid_i && (kind_i == CondScore) && !cond_i)
  `EUL_COVER(CondScoreNegThrHolds, valid_i && (kind_i == CondScore) && $past(neg_thr_i) && cond_i)

endmodule

bind eul_gdl_eng eul_cover_gdl u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (pass_valid_q),
    .kind_i   (kind_q),
    .cond_i   (cond_d),
    .tau_i    (obj_a_q[0] == ObjTau),
    .iso_a_i  (obj_a_q[0] == ObjEg && cuts_a_q.sel[3]),
    .iso_b_i  (obj_b_q[0] == ObjEg && cuts_b_q.sel[3]),
    .neg_thr_i(cuts_a_q.thr[CondThrW-1])
);

// verilator coverage_off
module eul_cover_gdl_vector
  import eul_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input tvec_t tvec_i
);

  `EUL_COVER(ScoreVectorNegative, tvec_i.valid && tvec_i.score < 0)
  `EUL_COVER(ScoreVectorPositive, tvec_i.valid && tvec_i.score > 0)

endmodule

bind eul_gdl eul_cover_gdl_vector u_cover_vector (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .tvec_i(tvec_q)
);
