`include "eul_assert.svh"

module eul_bdt
  import eul_pkg::*;
  import eul_gdl_pkg::TblRows;
  import eul_gdl_pkg::TblRowIdxW;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  eg_list_t  eg_list_i,
    input  jet_list_t jet_i,
    input  mu_list_t  mu_i,
    input  tau_list_t tau_i,
    input  tbl_req_t  tbl_req_i,
    output tbl_rsp_t  tbl_rsp_o,
    input  logic      copy_i,
    output logic      copy_done_o,
    output logic      clear_done_o,
    output score_t    score_o
);

  localparam int unsigned NumLists = 4;
  localparam int unsigned Quantities = 3;
  localparam int unsigned ListFeats = FeatEntries * Quantities;
  localparam int unsigned FeatSlots = 1 << FeatIdxW;
  localparam int unsigned NodeW = FeatIdxW + FeatW;
  localparam int unsigned NodeIdxW = $clog2(TreeNodes);
  localparam int unsigned LeafIdxW = $clog2(TreeLeaves);
  localparam int unsigned PairW = LeafW + 1;

  // word pages, BDT_NODE at 0x500 and BDT_LEAF at 0x600
  localparam logic [2:0] NodePage = 3'h5;
  localparam logic [2:0] LeafPage = 3'h6;

  // row r is requested in cycle TRowFirst + r after the strobe and read two cycles
  // later, then it passes the word, decision, leaf and sum stages
  localparam int unsigned ReadToScore = 6;
  localparam int unsigned TRowFirst = TScore - ReadToScore - (TblRows - 1);
  localparam int unsigned TDecide = TRowFirst + 3;
  localparam int unsigned RowLead = TRowFirst - TEgSorted;
  localparam int unsigned LastPhase = RowLead + TblRows - 2;
  localparam int unsigned PhaseW = $clog2(LastPhase + 1);

  // cycles to and from the jets
  localparam int unsigned EgLag = TJetSorted - TEgSorted;
  localparam int unsigned TauLag = TJetSorted - TTauSorted;
  localparam int unsigned MuLag = TJetSorted - TMuSorted;
  localparam int unsigned ScoreLag = TScore - TJetSorted;
  localparam int unsigned DecideLag = TDecide - TJetSorted;

  if (NumTrees != TreeLanes * TblRows || TreeLanes != 2) begin : g_tree_check
    $error("a table row holds one tree of each of the two lanes");
  end

  if (NumFeatures != NumLists * ListFeats || NumFeatures > FeatSlots) begin : g_feat_check
    $error("features are the leading entries of the four lists");
  end

  if (TblRows >= CyclesPerXing) begin : g_slot_check
    $error("table accesses need a free read cycle in every crossing");
  end

  if (TEgSorted >= TJetSorted || TTauSorted >= TJetSorted || TMuSorted >= TJetSorted)
  begin : g_order_check
    $error("the features are captured with the jets, which must arrive last");
  end

  if (EgLag >= CyclesPerXing || TauLag >= CyclesPerXing || TEgSorted < TMuSorted ||
      TEgSorted >= TMuSorted + CyclesPerXing) begin : g_hold_check
    $error("the e/gamma and tau lists are read with the jets and the muons with the e/gamma list");
  end

  if (TRowFirst <= TEgSorted || TRowFirst + TblRows - 1 > TEgSorted + CyclesPerXing)
  begin : g_read_check
    $error("the rows are read with the bank of the held e/gamma list");
  end

  if (TJetSorted + 1 > TDecide || TDecide + TblRows - 1 > TJetSorted + CyclesPerXing)
  begin : g_decide_check
    $error("the features must stay registered through the decisions of every row");
  end

  if (TScore > TJetSorted + CyclesPerXing + 1) begin : g_score_check
    $error("the score takes the tag of the features of its crossing");
  end

  typedef logic [ListFeats-1:0][FeatW-1:0] list_feat_t;
  typedef logic [LeafW-1:0] leaf_t;

  typedef struct packed {
    logic [FeatIdxW-1:0] feat;
    logic [FeatW-1:0]    thr;
  } node_t;

  typedef struct packed {
    leaf_t [TreeLeaves-1:0] leaf;
    node_t [TreeNodes-1:0]  node;
  } tree_t;

  typedef tree_t [TreeLanes-1:0] tbl_row_t;

  localparam int unsigned TblRowW = $bits(tbl_row_t);

  // features of one list, an invalid entry reads 0
  function automatic list_feat_t eg_features(eg_cand_t [FeatEntries-1:0] eg);
    list_feat_t feat;
    feat = '0;
    for (int e = 0; e < FeatEntries; e++) begin
      if (eg[e].valid) begin
        feat[Quantities*e]   = FeatW'(eg[e].et);
        feat[Quantities*e+1] = FeatW'(eg[e].eta);
        feat[Quantities*e+2] = FeatW'(eg[e].phi);
      end
    end
    return feat;
  endfunction

  function automatic list_feat_t jet_features(jet_t [FeatEntries-1:0] jet);
    list_feat_t feat;
    feat = '0;
    for (int e = 0; e < FeatEntries; e++) begin
      if (jet[e].valid) begin
        feat[Quantities*e]   = FeatW'(jet[e].et);
        feat[Quantities*e+1] = FeatW'(jet[e].eta);
        feat[Quantities*e+2] = FeatW'(jet[e].phi);
      end
    end
    return feat;
  endfunction

  function automatic list_feat_t mu_features(muon_t [FeatEntries-1:0] mu);
    list_feat_t feat;
    feat = '0;
    for (int e = 0; e < FeatEntries; e++) begin
      if (mu[e].valid) begin
        feat[Quantities*e]   = FeatW'(mu[e].pt);
        feat[Quantities*e+1] = FeatW'(mu[e].eta);
        feat[Quantities*e+2] = FeatW'(mu[e].phi);
      end
    end
    return feat;
  endfunction

  function automatic list_feat_t tau_features(tau_t [FeatEntries-1:0] tau);
    list_feat_t feat;
    feat = '0;
    for (int e = 0; e < FeatEntries; e++) begin
      if (tau[e].valid) begin
        feat[Quantities*e]   = FeatW'(tau[e].et);
        feat[Quantities*e+1] = FeatW'(tau[e].eta);
        feat[Quantities*e+2] = FeatW'(tau[e].phi);
      end
    end
    return feat;
  endfunction

  // the next crossing's muons arrive before the jets, so the muons are held from the e/gamma list
  list_feat_t mu_feat_q;

  always_ff @(posedge clk_i) begin
    if (eg_list_i.valid) begin
      mu_feat_q <= mu_features(mu_i.mu[FeatEntries-1:0]);
    end
  end

  // features of the crossing, captured with the jets, index 12L + 3e + q
  logic [NumFeatures-1:0][FeatW-1:0] feat_q;
  tag_t feat_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feat_tag_q <= '0;
    end else if (jet_i.valid) begin
      feat_tag_q <= jet_i.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jet_i.valid) begin
      feat_q <= {
        tau_features(tau_i.tau[FeatEntries-1:0]),
        mu_feat_q,
        jet_features(jet_i.jet[FeatEntries-1:0]),
        eg_features(eg_list_i.eg[FeatEntries-1:0])
      };
    end
  end

  // row reads, phase 0 in the cycle after the e/gamma list
  logic run_q;
  logic [PhaseW-1:0] phase_q;
  logic [PhaseW-1:0] rd_phase;
  logic rd_req;
  logic [TblRowIdxW-1:0] rd_row;
  logic rd_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      phase_q <= '0;
    end else if (eg_list_i.valid) begin
      run_q   <= 1'b1;
      phase_q <= '0;
    end else if (run_q) begin
      run_q   <= (phase_q != PhaseW'(LastPhase));
      phase_q <= phase_q + PhaseW'(1);
    end
  end

  assign rd_phase = phase_q - PhaseW'(RowLead - 1);
  assign rd_req   = run_q && (rd_phase < PhaseW'(TblRows));
  assign rd_row   = rd_phase[TblRowIdxW-1:0];

  // the last row is read with the next e/gamma list, so the bank is held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
    end else if (eg_list_i.valid) begin
      rd_bank_q <= eg_list_i.tag.bank;
    end
  end

  // word access decode, the request is held by eul_csr until it is answered
  // node words with n = 15 have no select, so they read 0 and keep the row on a write
  localparam int unsigned LaneWords = TreeNodes + TreeLeaves;
  localparam int unsigned AccWords = TreeLanes * LaneWords;

  logic [2:0] acc_page;
  logic acc_leaf;
  logic acc_lane;
  logic [LeafIdxW-1:0] acc_index;
  logic [TblRowIdxW-1:0] acc_row;
  logic [AccWords-1:0] acc_sel;

  assign acc_page  = tbl_req_i.addr[TblAddrW-1:TblAddrW-3];
  assign acc_leaf  = (acc_page == LeafPage);
  assign acc_lane  = tbl_req_i.addr[LeafIdxW];
  assign acc_index = tbl_req_i.addr[LeafIdxW-1:0];
  assign acc_row   = tbl_req_i.addr[LeafIdxW+1+:TblRowIdxW];

  always_comb begin
    for (int l = 0; l < TreeLanes; l++) begin
      for (int n = 0; n < TreeNodes; n++) begin
        acc_sel[LaneWords*l+n] = !acc_leaf && (acc_lane == 1'(l)) && (acc_index == LeafIdxW'(n));
      end
      for (int k = 0; k < TreeLeaves; k++) begin
        acc_sel[LaneWords*l+TreeNodes+k] = acc_leaf && (acc_lane == 1'(l)) &&
            (acc_index == LeafIdxW'(k));
      end
    end
  end

  // words of a row, the nodes of a lane ahead of its leaves
  function automatic logic [AccWords-1:0][31:0] row_words(tbl_row_t row);
    logic [AccWords-1:0][31:0] words;
    for (int l = 0; l < TreeLanes; l++) begin
      for (int n = 0; n < TreeNodes; n++) begin
        words[LaneWords*l+n] = 32'(row[l].node[n]);
      end
      for (int k = 0; k < TreeLeaves; k++) begin
        words[LaneWords*l+TreeNodes+k] = 32'(row[l].leaf[k]);
      end
    end
    return words;
  endfunction

  localparam logic [AccWords-1:0][31:0] AccStored = row_words('1);

  tbl_row_t acc_tbl_row;
  tbl_row_t acc_wrow;
  logic [AccWords-1:0][31:0] acc_words;
  logic [AccWords-1:0][31:0] acc_wwords;
  logic acc_valid;

  assign acc_words = row_words(acc_tbl_row);

  always_comb begin
    for (int l = 0; l < TreeLanes; l++) begin
      for (int n = 0; n < TreeNodes; n++) begin
        acc_wrow[l].node[n] = acc_wwords[LaneWords*l+n][NodeW-1:0];
      end
      for (int k = 0; k < TreeLeaves; k++) begin
        acc_wrow[l].leaf[k] = acc_wwords[LaneWords*l+TreeNodes+k][LeafW-1:0];
      end
    end
  end

  // tree table, row r holds tree 2r in lane 0 and tree 2r+1 in lane 1
  logic tbl_valid;
  logic [TblRowIdxW-1:0] tbl_row;
  tbl_row_t tbl_data;

  eul_gdl_tbl #(
      .Width(TblRowW)
  ) u_tbl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_req_i    (rd_req),
      .rd_row_i    (rd_row),
      .rd_bank_i   (rd_bank_q),
      .rd_valid_o  (tbl_valid),
      .rd_row_o    (tbl_row),
      .rd_data_o   (tbl_data),
      .acc_req_i   (tbl_req_i.req),
      .acc_bank_i  (tbl_req_i.bank),
      .acc_we_i    (tbl_req_i.we),
      .acc_row_i   (acc_row),
      .acc_valid_o (acc_valid),
      .acc_row_o   (acc_tbl_row),
      .acc_wrow_i  (acc_wrow),
      .copy_i      (copy_i),
      .copy_done_o (copy_done_o),
      .clear_done_o(clear_done_o)
  );

  eul_gdl_word #(
      .Words (AccWords),
      .Stored(AccStored)
  ) u_word (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (tbl_req_i.req),
      .sel_i      (acc_sel),
      .we_i       (tbl_req_i.we),
      .wdata_i    (tbl_req_i.wdata),
      .row_valid_i(acc_valid),
      .row_i      (acc_words),
      .wrow_o     (acc_wwords),
      .ack_o      (tbl_rsp_o.ack),
      .rdata_o    (tbl_rsp_o.rdata)
  );

  // table words, the leaves are kept one more cycle for the decisions
  logic word_valid_q;
  logic [TblRowIdxW-1:0] word_row_q;
  tbl_row_t word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_row_q   <= '0;
    end else begin
      word_valid_q <= tbl_valid;
      word_row_q   <= tbl_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_valid) begin
      word_q <= tbl_data;
    end
  end

  // decisions of all nodes, indices 48 to 63 read 0
  logic [FeatSlots-1:0][FeatW-1:0] feat_slots;
  logic [TreeLanes-1:0][TreeNodes-1:0][FeatIdxW-1:0] node_feat;
  logic [TreeLanes-1:0][TreeNodes-1:0][FeatW-1:0] node_thr;
  logic [TreeLanes-1:0][TreeNodes-1:0][FeatW-1:0] node_x;
  logic [TreeLanes-1:0][TreeNodes-1:0] decide;

  always_comb begin
    feat_slots = '0;
    feat_slots[NumFeatures-1:0] = feat_q;
    for (int l = 0; l < TreeLanes; l++) begin
      for (int n = 0; n < TreeNodes; n++) begin
        node_feat[l][n] = word_q[l].node[n].feat;
        node_thr[l][n] = word_q[l].node[n].thr;
        node_x[l][n] = feat_slots[node_feat[l][n]];
        decide[l][n] = (node_x[l][n] >= node_thr[l][n]);
      end
    end
  end

  logic dec_valid_q;
  logic [TblRowIdxW-1:0] dec_row_q;
  logic [TreeLanes-1:0][TreeNodes-1:0] decide_q;
  leaf_t [TreeLanes-1:0][TreeLeaves-1:0] leaf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
      dec_row_q   <= '0;
    end else begin
      dec_valid_q <= word_valid_q;
      dec_row_q   <= word_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_q) begin
      decide_q <= decide;
      for (int l = 0; l < TreeLanes; l++) begin
        leaf_q[l] <= word_q[l].leaf;
      end
    end
  end

  // path and leaf of each tree, and the sum of the pair
  logic [TreeLanes-1:0][LeafIdxW-1:0] leaf_idx;
  leaf_t [TreeLanes-1:0] leaf;
  logic [PairW-1:0] pair;

  always_comb begin
    for (int l = 0; l < TreeLanes; l++) begin
      logic [NodeIdxW-1:0] node;
      node = '0;
      for (int level = 0; level < TreeDepth; level++) begin
        leaf_idx[l][TreeDepth-1-level] = decide_q[l][node];
        node = {node[NodeIdxW-2:0], 1'b1} + NodeIdxW'(decide_q[l][node]);
      end
      leaf[l] = leaf_q[l][leaf_idx[l]];
    end
    pair = {leaf[0][LeafW-1], leaf[0]} + {leaf[1][LeafW-1], leaf[1]};
  end

  logic pair_valid_q;
  logic [TblRowIdxW-1:0] pair_row_q;
  logic [PairW-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      pair_row_q   <= '0;
    end else begin
      pair_valid_q <= dec_valid_q;
      pair_row_q   <= dec_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_q) begin
      pair_q <= pair;
    end
  end

  // score, row 0 starts the sum
  logic pair_last;
  logic [ScoreW-1:0] sum;
  logic [ScoreW-1:0] acc_q;

  assign pair_last = pair_valid_q && (pair_row_q == TblRowIdxW'(TblRows - 1));
  assign sum = ((pair_row_q == '0) ? '0 : acc_q) + {{(ScoreW - PairW) {pair_q[PairW-1]}}, pair_q};

  always_ff @(posedge clk_i) begin
    if (pair_valid_q) begin
      acc_q <= sum;
    end
  end

  score_t score_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_q <= '0;
    end else begin
      score_q.valid <= pair_last;
      if (pair_last) begin
        score_q.tag   <= feat_tag_q;
        score_q.score <= sum;
      end
    end
  end

  assign score_o = score_q;

  `EUL_SINCE_RESET(settled_q, 32)

  // verilator lint_off TICKCOUNT
  // a long $past is fine in a simulation-only check

  // lists on schedule, one crossing each
  `EUL_ASSERT(EgOnSchedule, settled_q > EgLag |-> jet_i.valid == $past(eg_list_i.valid, EgLag))
  `EUL_ASSERT(TauOnSchedule, settled_q > TauLag |-> jet_i.valid == $past(tau_i.valid, TauLag))
  `EUL_ASSERT(MuOnSchedule, settled_q > MuLag |-> jet_i.valid == $past(mu_i.valid, MuLag))
  `EUL_ASSERT(EgTag, settled_q > EgLag && jet_i.valid |-> jet_i.tag == $past(eg_list_i.tag, EgLag))
  `EUL_ASSERT(TauTag, settled_q > TauLag && jet_i.valid |-> jet_i.tag == $past(tau_i.tag, TauLag))
  `EUL_ASSERT(MuTag, settled_q > MuLag && jet_i.valid |-> jet_i.tag == $past(mu_i.tag, MuLag))
  for (genvar k = 1; k < CyclesPerXing; k++) begin : g_spacing
    `EUL_ASSERT(JetSpacing, settled_q > k && jet_i.valid |-> !$past(jet_i.valid, k))
  end

  // lists read with the jets, and the muons with the e/gamma list, are of the same crossing
  `EUL_ASSERT(EgHeld, jet_i.valid |-> eg_list_i.tag == jet_i.tag)
  `EUL_ASSERT(TauHeld, jet_i.valid |-> tau_i.tag == jet_i.tag)
  `EUL_ASSERT(MuHeld, eg_list_i.valid |-> mu_i.tag == eg_list_i.tag)

  // table reads only in the eight row slots of a crossing, in its own bank
  for (genvar r = 0; r < TblRows; r++) begin : g_read_slot
    `EUL_ASSERT(ReadSlot,
                settled_q > RowLead + r |-> (rd_req && rd_row == TblRowIdxW'(r)) == $past(
                    eg_list_i.valid, RowLead + r
                ))
  end
  `EUL_ASSERT(ReadTimed, settled_q > 2 |-> tbl_valid == $past(rd_req, 2))
  `EUL_ASSERT(ReadRow, tbl_valid |-> tbl_row == $past(rd_row, 2))
  `EUL_ASSERT(ReadBank, word_valid_q |-> $past(rd_bank_q, 3) == feat_tag_q.bank)
  `EUL_ASSERT(FeaturesFirst, word_valid_q && word_row_q == '0 |-> $past(jet_i.valid, DecideLag))
  `EUL_ASSERT_ROWS(Sum, pair_valid_q, pair_row_q, feat_tag_q, TblRows)

  // score of every crossing, with its tag
  `EUL_ASSERT(ScoreOnSchedule, settled_q > ScoreLag |-> score_o.valid == $past
                               (jet_i.valid, ScoreLag))
  `EUL_ASSERT(ScoreTag, settled_q > ScoreLag && score_o.valid |-> score_o.tag == $past(jet_i.tag,
                                                                                       ScoreLag))
  // verilator lint_on TICKCOUNT

  // word accesses
  `EUL_ASSERT(AccessPage, tbl_req_i.req |-> acc_page == NodePage || acc_page == LeafPage)
  `EUL_ASSERT(CopyDoneOnce, copy_done_o |=> !copy_done_o)

endmodule
