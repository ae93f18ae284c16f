`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_bdt
  import eul_pkg::*;
(
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input eg_list_t                                               eg_list_i,
    input jet_list_t                                              jet_i,
    input mu_list_t                                               mu_i,
    input tau_list_t                                              tau_i,
    // nodes of the two trees in the decision stage
    input logic                                                   node_valid_i,
    input logic      [TreeLanes-1:0][TreeNodes-1:0][FeatIdxW-1:0] node_feat_i,
    input logic      [TreeLanes-1:0][TreeNodes-1:0][   FeatW-1:0] node_thr_i,
    input logic      [TreeLanes-1:0][TreeNodes-1:0][   FeatW-1:0] node_x_i,
    // leaves reached
    input logic                                                   leaf_valid_i,
    input logic      [TreeLanes-1:0][TreeDepth-1:0]               leaf_i,
    input score_t                                                 score_i,
    // table
    input tbl_req_t                                               tbl_req_i,
    input logic                                                   tbl_ack_i,
    input logic      [          3:0]                              acc_wait_i,
    input logic                                                   copy_done_i
);

  localparam logic [2:0] LeafPage = 3'h6;

  // leaf indices of each lane
  `EUL_COVER(BdtLane0Leaf0, leaf_valid_i && leaf_i[0] == 4'd0)
  `EUL_COVER(BdtLane0Leaf1, leaf_valid_i && leaf_i[0] == 4'd1)
  `EUL_COVER(BdtLane0Leaf2, leaf_valid_i && leaf_i[0] == 4'd2)
  `EUL_COVER(BdtLane0Leaf3, leaf_valid_i && leaf_i[0] == 4'd3)
  `EUL_COVER(BdtLane0Leaf4, leaf_valid_i && leaf_i[0] == 4'd4)
  `EUL_COVER(BdtLane0Leaf5, leaf_valid_i && leaf_i[0] == 4'd5)
  `EUL_COVER(BdtLane0Leaf6, leaf_valid_i && leaf_i[0] == 4'd6)
  `EUL_COVER(BdtLane0Leaf7, leaf_valid_i && leaf_i[0] == 4'd7)
  `EUL_COVER(BdtLane0Leaf8, leaf_valid_i && leaf_i[0] == 4'd8)
  `EUL_COVER(BdtLane0Leaf9, leaf_valid_i && leaf_i[0] == 4'd9)
  `EUL_COVER(BdtLane0Leaf10, leaf_valid_i && leaf_i[0] == 4'd10)
  `EUL_COVER(BdtLane0Leaf11, leaf_valid_i && leaf_i[0] == 4'd11)
  `EUL_COVER(BdtLane0Leaf12, leaf_valid_i && leaf_i[0] == 4'd12)
  `EUL_COVER(BdtLane0Leaf13, leaf_valid_i && leaf_i[0] == 4'd13)
  `EUL_COVER(BdtLane0Leaf14, leaf_valid_i && leaf_i[0] == 4'd14)
  `EUL_COVER(BdtLane0Leaf15, leaf_valid_i && leaf_i[0] == 4'd15)
  `EUL_COVER(BdtLane1Leaf0, leaf_valid_i && leaf_i[1] == 4'd0)
  `EUL_COVER(BdtLane1Leaf1, leaf_valid_i && leaf_i[1] == 4'd1)
  `EUL_COVER(BdtLane1Leaf2, leaf_valid_i && leaf_i[1] == 4'd2)
  `EUL_COVER(BdtLane1Leaf3, leaf_valid_i && leaf_i[1] == 4'd3)
  `EUL_COVER(BdtLane1Leaf4, leaf_valid_i && leaf_i[1] == 4'd4)
  `EUL_COVER(BdtLane1Leaf5, leaf_valid_i && leaf_i[1] == 4'd5)
  `EUL_COVER(BdtLane1Leaf6, leaf_valid_i && leaf_i[1] == 4'd6)
  `EUL_COVER(BdtLane1Leaf7, leaf_valid_i && leaf_i[1] == 4'd7)
  `EUL_COVER(BdtLane1Leaf8, leaf_valid_i && leaf_i[1] == 4'd8)
  `EUL_COVER(BdtLane1Leaf9, leaf_valid_i && leaf_i[1] == 4'd9)
  `EUL_COVER(BdtLane1Leaf10, leaf_valid_i && leaf_i[1] == 4'd10)
  `EUL_COVER(BdtLane1Leaf11, leaf_valid_i && leaf_i[1] == 4'd11)
  `EUL_COVER(BdtLane1Leaf12, leaf_valid_i && leaf_i[1] == 4'd12)
  `EUL_COVER(BdtLane1Leaf13, leaf_valid_i && leaf_i[1] == 4'd13)
  `EUL_COVER(BdtLane1Leaf14, leaf_valid_i && leaf_i[1] == 4'd14)
  `EUL_COVER(BdtLane1Leaf15, leaf_valid_i && leaf_i[1] == 4'd15)

  // node cases; after reset every node reads 0, so the threshold 0 case asks
  // for a tree that also has a node above 0
  logic at_threshold;
  logic high_index;
  logic zero_in_tree;

  always_comb begin
    at_threshold = 1'b0;
    high_index   = 1'b0;
    zero_in_tree = 1'b0;
    for (int l = 0; l < TreeLanes; l++) begin
      logic any_zero;
      logic any_above;
      any_zero  = 1'b0;
      any_above = 1'b0;
      for (int n = 0; n < TreeNodes; n++) begin
        at_threshold |= node_thr_i[l][n] != '0 && node_x_i[l][n] == node_thr_i[l][n];
        high_index |= 32'(node_feat_i[l][n]) >= NumFeatures && node_thr_i[l][n] != '0;
        any_zero |= node_thr_i[l][n] == '0;
        any_above |= node_thr_i[l][n] != '0;
      end
      zero_in_tree |= any_zero && any_above;
    end
  end

  `EUL_COVER(BdtFeatAtThreshold, node_valid_i && at_threshold)
  `EUL_COVER(BdtFeatIndexHigh, node_valid_i && high_index)
  `EUL_COVER(BdtThresholdZero, node_valid_i && zero_in_tree)

  // leading four entries of a list with both a valid and an invalid entry
  logic [FeatEntries-1:0] eg_lead;
  logic [FeatEntries-1:0] jet_lead;
  logic [FeatEntries-1:0] mu_lead;
  logic [FeatEntries-1:0] tau_lead;

  always_comb begin
    for (int e = 0; e < FeatEntries; e++) begin
      eg_lead[e]  = eg_list_i.eg[e].valid;
      jet_lead[e] = jet_i.jet[e].valid;
      mu_lead[e]  = mu_i.mu[e].valid;
      tau_lead[e] = tau_i.tau[e].valid;
    end
  end

  `EUL_COVER(BdtEgLeadInvalid, eg_list_i.valid && eg_lead != '0 && eg_lead != '1)
  `EUL_COVER(BdtJetLeadInvalid, jet_i.valid && jet_lead != '0 && jet_lead != '1)
  `EUL_COVER(BdtMuLeadInvalid, mu_i.valid && mu_lead != '0 && mu_lead != '1)
  `EUL_COVER(BdtTauLeadInvalid, tau_i.valid && tau_lead != '0 && tau_lead != '1)

  // score range
  `EUL_COVER(BdtScoreLowest, score_i.valid && score_i.score == -16'sd32768)
  `EUL_COVER(BdtScoreHighest, score_i.valid && score_i.score == 16'sd32752)
  `EUL_COVER(BdtScoreNegative, score_i.valid && score_i.score < 0)
  `EUL_COVER(BdtScorePositive, score_i.valid && score_i.score > 0)

  // table accesses
  logic acc_leaf;

  assign acc_leaf = tbl_req_i.addr[TblAddrW-1:TblAddrW-3] == LeafPage;

  // one cycle in the wait state is the access taking the read port at once
  `EUL_COVER(BdtAccessWaited, acc_wait_i > 4'd1)
  `EUL_COVER(BdtCopyDone, copy_done_i)
  `EUL_COVER(BdtNodeWrite, tbl_ack_i && tbl_req_i.we && !acc_leaf)
  `EUL_COVER(BdtLeafWrite, tbl_ack_i && tbl_req_i.we && acc_leaf)
  `EUL_COVER(BdtNodeRead, tbl_ack_i && !tbl_req_i.we && !acc_leaf)
  `EUL_COVER(BdtLeafRead, tbl_ack_i && !tbl_req_i.we && acc_leaf)

endmodule

bind eul_bdt eul_cover_bdt u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .eg_list_i   (eg_list_i),
    .jet_i       (jet_i),
    .mu_i        (mu_i),
    .tau_i       (tau_i),
    .node_valid_i(word_valid_q),
    .node_feat_i (node_feat),
    .node_thr_i  (node_thr),
    .node_x_i    (node_x),
    .leaf_valid_i(dec_valid_q),
    .leaf_i      (leaf_idx),
    .score_i     (score_o),
    .tbl_req_i   (tbl_req_i),
    .tbl_ack_i   (tbl_rsp_o.ack),
    .acc_wait_i  (u_tbl.acc_wait_q),
    .copy_done_i (copy_done_o)
);
