`include "eul_assert.svh"

module eul_gdl
  import eul_pkg::*;
  import eul_gdl_pkg::*;
#(
    // fewer engines, algorithms and pair lanes only for a reduced layout run
    parameter int unsigned NumBuiltEngines   = NumEngines,
    parameter int unsigned NumBuiltAlgos     = NumAlgos,
    parameter int unsigned NumBuiltPairLanes = PairLanes
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  eg_list_t           eg_list_i,
    input  eg_cat_list_t       eg_i,
    input  jet_list_t          jet_i,
    input  mu_list_t           mu_i,
    input  tau_list_t          tau_i,
    input  sums_t              sums_i,
    input  score_t             score_i,
    input  gdl_cfg_t     [1:0] cfg_i,
    input  tbl_req_t           tbl_req_i,
    output tbl_rsp_t           tbl_rsp_o,
    input  logic               copy_i,
    output logic               copy_done_o,
    output logic               clear_done_o,
    input  logic               ps_clear_i,
    output algo_res_t          algo_o,
    output tvec_t              tvec_o
);

  // lists that arrive before the categorized e/gamma are held, newest first
  localparam int unsigned MuHold = (TEgCat - TMuSorted - 1) / CyclesPerXing + 1;
  localparam int unsigned JetHold = (TEgCat - TJetSorted - 1) / CyclesPerXing + 1;
  localparam int unsigned TauHold = (TEgCat - TTauSorted - 1) / CyclesPerXing + 1;
  localparam int unsigned SumHold = (TEgCat - TSums - 1) / CyclesPerXing + 1;
  localparam int unsigned MuPairHold = (PairStart - 2 - TMuSorted) / CyclesPerXing;

  // cycles after the e/gamma list at which each step loads
  localparam int unsigned StepTag = 10;
  localparam int unsigned StepSelect = 12;
  localparam int unsigned StepLookup = 13;
  localparam int unsigned StepScale = 14;
  localparam int unsigned StepPost = 15;
  localparam int unsigned StepOut = 16;
  localparam int unsigned AlgoLatency = TAlgo - TEgCat;
  localparam int unsigned AlgoGroups = NumAlgos / AlgosPerRow;
  localparam int unsigned AlgoRowLag = 2;
  localparam int unsigned PhaseW = 4;

  if (AlgoLatency != StepOut + 1) begin : g_latency_check
    $error("decision pipeline is built for 17 cycles");
  end

  if (TVector != TEgCat + 1) begin : g_vector_check
    $error("trigger vector is registered from the e/gamma list");
  end

  if (TScore != TEgCat) begin : g_score_check
    $error("the score is taken into the trigger vector with the e/gamma list");
  end

  if (MuPairHold >= MuHold) begin : g_mu_pair_check
    $error("the pair unit takes its muons from the held lists");
  end

  if (NumBuiltEngines < 1 || NumBuiltEngines > NumEngines) begin : g_engines_check
    $error("eul_gdl: NumBuiltEngines outside 1 to NumEngines");
  end

  if (NumBuiltAlgos < 1 || NumBuiltAlgos > NumAlgos) begin : g_algos_check
    $error("eul_gdl: NumBuiltAlgos outside 1 to NumAlgos");
  end

  // held lists
  mu_list_t [MuHold-1:0] mu_q;
  jet_list_t [JetHold-1:0] jet_q;
  tau_list_t [TauHold-1:0] tau_q;
  sums_t [SumHold-1:0] sums_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mu_q <= '0;
    end else if (mu_i.valid) begin
      mu_q[0] <= mu_i;
      for (int k = 1; k < MuHold; k++) begin
        mu_q[k] <= mu_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_q <= '0;
    end else if (jet_i.valid) begin
      jet_q[0] <= jet_i;
      for (int k = 1; k < JetHold; k++) begin
        jet_q[k] <= jet_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tau_q <= '0;
    end else if (tau_i.valid) begin
      tau_q[0] <= tau_i;
      for (int k = 1; k < TauHold; k++) begin
        tau_q[k] <= tau_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_q <= '0;
    end else if (sums_i.valid) begin
      sums_q[0] <= sums_i;
      for (int k = 1; k < SumHold; k++) begin
        sums_q[k] <= sums_q[k-1];
      end
    end
  end

  // trigger vector, held for the condition cycles
  tvec_t tvec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvec_q <= '0;
    end else begin
      tvec_q.valid <= eg_i.valid;
      if (eg_i.valid) begin
        tvec_q.tag   <= eg_i.tag;
        tvec_q.eg    <= eg_i.eg;
        tvec_q.jet   <= jet_q[JetHold-1].jet;
        tvec_q.mu    <= mu_q[MuHold-1].mu;
        tvec_q.tau   <= tau_q[TauHold-1].tau;
        tvec_q.vtx   <= eg_i.vtx;
        tvec_q.sums  <= sums_q[SumHold-1];
        tvec_q.score <= score_i.score;
      end
    end
  end

  assign tvec_o = tvec_q;

  // step pulses, bit k is the list's valid k+1 cycles later
  logic [StepOut-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[StepOut-2:0], eg_i.valid};
    end
  end

  // table read phase, 0 in the cycle after the list, and its next value for the read requests
  logic run_q;
  logic [PhaseW-1:0] phase_q;
  logic run_next;
  logic [PhaseW-1:0] phase_next;
  logic bank_next;

  assign run_next   = eg_i.valid || (run_q && (phase_q != PhaseW'(CyclesPerXing - 1)));
  assign phase_next = eg_i.valid ? '0 : phase_q + PhaseW'(1);
  assign bank_next  = eg_i.valid ? eg_i.tag.bank : tvec_q.tag.bank;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      phase_q <= '0;
    end else if (eg_i.valid) begin
      run_q   <= 1'b1;
      phase_q <= '0;
    end else if (run_q) begin
      run_q   <= (phase_q != PhaseW'(CyclesPerXing - 1));
      phase_q <= phase_q + PhaseW'(1);
    end
  end

  // table access decode, the request is held by eul_csr until it is answered
  // words 6 and 7 of a condition have no select, so they read 0 and keep the row on a write
  localparam int unsigned CondSlots = NumEngines * CondWords;
  localparam int unsigned AccWords = CondSlots + AlgosPerRow * AlgoWords;

  logic acc_algo;
  logic [TblRowIdxW-1:0] acc_row;
  logic [AccWords-1:0] acc_sel;

  assign acc_algo = tbl_req_i.addr[10];
  assign acc_row  = acc_algo ? tbl_req_i.addr[7:5] : tbl_req_i.addr[5:3];

  always_comb begin
    acc_sel = '0;

    // words of engines not built are neither read nor written
    for (int e = 0; e < NumBuiltEngines; e++) begin
      for (int j = 0; j < CondWords; j++) begin
        acc_sel[CondWords*e+j] = !acc_algo && (tbl_req_i.addr[9:6] == 4'(e)) &&
            (tbl_req_i.addr[2:0] == CondWordIdxW'(j));
      end
    end

    for (int a = 0; a < AlgosPerRow; a++) begin
      for (int j = 0; j < AlgoWords; j++) begin
        acc_sel[CondSlots+AlgoWords*a+j] = acc_algo && (tbl_req_i.addr[4:2] == 3'(a)) &&
            (tbl_req_i.addr[1:0] == AlgoWordIdxW'(j));
      end
    end
  end

  // condition table, row t holds condition 8e+t of every engine
  logic cond_rd_en;
  logic cond_rd_req;
  logic cond_valid;
  logic [TblRowIdxW-1:0] cond_row;
  logic [CondRowW-1:0] cond_data;
  logic cond_acc_valid;
  logic [CondRowW-1:0] cond_acc_row;
  cond_store_t [NumEngines-1:0] cond_wrow;
  logic cond_copy_done;
  logic cond_clear_done;

  assign cond_rd_en  = run_q && (phase_q < PhaseW'(TblRows));
  assign cond_rd_req = run_next && (phase_next < PhaseW'(TblRows));

  eul_gdl_tbl #(
      .Width(CondRowW)
  ) u_cond_tbl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_req_i    (cond_rd_req),
      .rd_row_i    (phase_next[TblRowIdxW-1:0]),
      .rd_bank_i   (bank_next),
      .rd_valid_o  (cond_valid),
      .rd_row_o    (cond_row),
      .rd_data_o   (cond_data),
      .acc_req_i   (tbl_req_i.req && !acc_algo),
      .acc_bank_i  (tbl_req_i.bank),
      .acc_we_i    (tbl_req_i.we),
      .acc_row_i   (acc_row),
      .acc_valid_o (cond_acc_valid),
      .acc_row_o   (cond_acc_row),
      .acc_wrow_i  (cond_wrow),
      .copy_i      (copy_i),
      .copy_done_o (cond_copy_done),
      .clear_done_o(cond_clear_done)
  );

  // algorithm table, read two cycles behind the conditions so that the
  // next crossing's rows land only after this one has used them
  logic algo_rd_en;
  logic [PhaseW-1:0] algo_phase;
  logic algo_rd_req;
  logic [PhaseW-1:0] algo_phase_next;
  logic algo_valid;
  logic [TblRowIdxW-1:0] algo_row;
  logic [AlgoRowW-1:0] algo_data;
  logic algo_acc_valid;
  logic [AlgoRowW-1:0] algo_acc_row;
  algo_store_t [AlgosPerRow-1:0] algo_wrow;
  logic algo_copy_done;
  logic algo_clear_done;

  assign algo_phase = phase_q - PhaseW'(AlgoRowLag);
  assign algo_rd_en = run_q && (phase_q >= PhaseW'(AlgoRowLag)) && (algo_phase < PhaseW'(TblRows));
  assign algo_phase_next = phase_next - PhaseW'(AlgoRowLag);
  assign algo_rd_req = run_next && (phase_next >= PhaseW'(AlgoRowLag)) &&
                       (algo_phase_next < PhaseW'(TblRows));

  eul_gdl_tbl #(
      .Width(AlgoRowW)
  ) u_algo_tbl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_req_i    (algo_rd_req),
      .rd_row_i    (algo_phase_next[TblRowIdxW-1:0]),
      .rd_bank_i   (bank_next),
      .rd_valid_o  (algo_valid),
      .rd_row_o    (algo_row),
      .rd_data_o   (algo_data),
      .acc_req_i   (tbl_req_i.req && acc_algo),
      .acc_bank_i  (tbl_req_i.bank),
      .acc_we_i    (tbl_req_i.we),
      .acc_row_i   (acc_row),
      .acc_valid_o (algo_acc_valid),
      .acc_row_o   (algo_acc_row),
      .acc_wrow_i  (algo_wrow),
      .copy_i      (copy_i),
      .copy_done_o (algo_copy_done),
      .clear_done_o(algo_clear_done)
  );

  // word access of both tables, one table answers at a time
  function automatic logic [AccWords-1:0][31:0] row_words(logic [CondRowW-1:0] cond,
                                                          logic [AlgoRowW-1:0] algo);
    logic [AccWords-1:0][31:0] words;
    for (int e = 0; e < NumEngines; e++) begin
      words[CondWords*e+:CondWords] = cond_unpack(cond[CondStoreW*e+:CondStoreW]);
    end
    for (int a = 0; a < AlgosPerRow; a++) begin
      words[CondSlots+AlgoWords*a+:AlgoWords] = algo_unpack(algo[AlgoStoreW*a+:AlgoStoreW]);
    end
    return words;
  endfunction

  localparam logic [AccWords-1:0][31:0] AccStored = row_words('1, '1);

  logic [AccWords-1:0][31:0] acc_words;
  logic [AccWords-1:0][31:0] acc_wwords;

  assign acc_words = row_words(cond_acc_row, algo_acc_row);

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      cond_wrow[e] = cond_pack(acc_wwords[CondWords*e+:CondWords]);
    end
    for (int a = 0; a < AlgosPerRow; a++) begin
      algo_wrow[a] = algo_pack(acc_wwords[CondSlots+AlgoWords*a+:AlgoWords]);
    end
  end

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
      .row_valid_i(cond_acc_valid || algo_acc_valid),
      .row_i      (acc_words),
      .wrow_o     (acc_wwords),
      .ack_o      (tbl_rsp_o.ack),
      .rdata_o    (tbl_rsp_o.rdata)
  );

  // copy and clear status
  logic cond_copied_q;
  logic algo_copied_q;
  logic copy_done_q;
  logic clear_done_q;
  logic cond_copied;
  logic algo_copied;

  assign cond_copied = cond_copied_q | cond_copy_done;
  assign algo_copied = algo_copied_q | algo_copy_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_copied_q <= 1'b0;
      algo_copied_q <= 1'b0;
      copy_done_q   <= 1'b0;
      clear_done_q  <= 1'b0;
    end else begin
      copy_done_q   <= cond_copied && algo_copied;
      cond_copied_q <= cond_copied && !algo_copied;
      algo_copied_q <= algo_copied && !cond_copied;
      clear_done_q  <= cond_clear_done && algo_clear_done;
    end
  end

  assign copy_done_o  = copy_done_q;
  assign clear_done_o = clear_done_q;

  // pair kinematics of the crossing, from the sorted lists
  pair_set_t pair;
  tag_t pair_tag;

  eul_gdl_pair #(
      .NumBuiltLanes(NumBuiltPairLanes)
  ) u_pair (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .eg_list_i (eg_list_i),
      .jet_i     (jet_i),
      .mu_i      (mu_q[MuPairHold]),
      .pair_o    (pair),
      .pair_tag_o(pair_tag)
  );

  // condition engines
  // each engine keeps one copy of its condition bits per group of eight algorithms
  logic [AlgoGroups-1:0][NumEngines-1:0][CondsPerEngine-1:0] eng_cond;
  logic [NumEngines-1:0][AlgoGroups-1:0][CondsPerEngine-1:0] eng_cond_out;

  always_comb begin
    for (int g = 0; g < AlgoGroups; g++) begin
      for (int e = 0; e < NumEngines; e++) begin
        eng_cond[g][e] = eng_cond_out[e][g];
      end
    end
  end

  for (genvar e = 0; e < NumEngines; e++) begin : g_eng
    if (e < NumBuiltEngines) begin : g_built
      eul_gdl_eng #(
          .Copies(AlgoGroups)
      ) u_eng (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .word_valid_i(cond_valid),
          .word_row_i  (cond_row),
          .word_i      (cond_data[CondStoreW*e+:CondStoreW]),
          .eg_i        (tvec_q.eg),
          .jet_i       (tvec_q.jet),
          .mu_i        (tvec_q.mu),
          .tau_i       (tvec_q.tau),
          .sum_bits_i  (tvec_q.sums.bits),
          .score_i     (tvec_q.score),
          .pair_i      (pair),
          .cond_o      (eng_cond_out[e])
      );
    end else begin : g_unbuilt
      assign eng_cond_out[e] = '0;
    end
  end

  // crossing of the algorithm steps, with its controls copied near their users
  tag_t algo_tag_q;
  logic [AlgoGroups-1:0] trig_en_q;
  logic [AlgoGroups-1:0] select_q;
  logic [AlgoGroups-1:0] lookup_q;
  logic [NumAlgos-1:0] scale_q;
  logic [NumAlgos-1:0] ps_clear_q;
  logic [NumAlgos-1:0] load_q;
  logic [NumAlgos-1:0] mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      algo_tag_q <= '0;
      trig_en_q  <= '0;
      select_q   <= '0;
      lookup_q   <= '0;
      scale_q    <= '0;
      ps_clear_q <= '0;
      load_q     <= '0;
      mask_q     <= '0;
    end else begin
      if (step_q[StepTag-1]) begin
        algo_tag_q <= tvec_q.tag;
        trig_en_q  <= {AlgoGroups{tvec_q.tag.trig_en}};
      end
      select_q   <= {AlgoGroups{step_q[StepSelect-2]}};
      lookup_q   <= {AlgoGroups{step_q[StepLookup-2]}};
      scale_q    <= {NumAlgos{step_q[StepScale-2]}};
      ps_clear_q <= {NumAlgos{ps_clear_i}};
      for (int a = 0; a < NumAlgos; a++) begin
        load_q[a] <= algo_rd_en && (algo_phase[TblRowIdxW-1:0] == TblRowIdxW'(a / AlgosPerRow));
      end
      if (step_q[StepScale-1]) begin
        mask_q <= cfg_i[algo_tag_q.bank].algo_mask;
      end
    end
  end

  // algorithms
  logic [NumAlgos-1:0] algo_pre;
  logic [NumAlgos-1:0] algo_pass;

  for (genvar a = 0; a < NumAlgos; a++) begin : g_algo
    localparam int unsigned Group = a / AlgosPerRow;
    localparam int unsigned Slot = a % AlgosPerRow;

    if (a < NumBuiltAlgos) begin : g_built
      eul_gdl_algo u_algo (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .cfg_load_i(load_q[a]),
          .cfg_i     (algo_unpack(algo_data[AlgoStoreW*Slot+:AlgoStoreW])),
          .select_i  (select_q[Group]),
          .cond_i    (eng_cond[Group]),
          .lookup_i  (lookup_q[Group]),
          .trig_en_i (trig_en_q[Group]),
          .scale_i   (scale_q[a]),
          .ps_clear_i(ps_clear_q[a]),
          .pre_o     (algo_pre[a]),
          .pass_o    (algo_pass[a])
      );
    end else begin : g_unbuilt
      assign algo_pre[a]  = 1'b0;
      assign algo_pass[a] = 1'b0;
    end
  end

  // mask, final OR and result; the mask of the crossing is held until the next one scales
  logic [NumAlgos-1:0] pre_q;
  logic [NumAlgos-1:0] pass_q;
  logic [NumAlgos-1:0] post;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q  <= '0;
      pass_q <= '0;
    end else if (step_q[StepPost-1]) begin
      pre_q  <= algo_pre;
      pass_q <= algo_pass;
    end
  end

  assign post = pass_q & mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      algo_o <= '0;
    end else begin
      algo_o.valid <= step_q[StepOut-1];
      if (step_q[StepOut-1]) begin
        algo_o.tag <= algo_tag_q;
        algo_o.final_or <= |post;
        algo_o.pre <= pre_q;
        algo_o.post <= post;
        algo_o.pass <= pass_q;
      end
    end
  end

  `EUL_SINCE_RESET(settled_q, 32)

  // input streams
  for (genvar k = 1; k < CyclesPerXing; k++) begin : g_spacing
    `EUL_ASSERT(EgSpacing, settled_q > k && eg_i.valid |-> !$past(eg_i.valid, k))
    `EUL_ASSERT(JetSpacing, settled_q > k && jet_i.valid |-> !$past(jet_i.valid, k))
    `EUL_ASSERT(MuSpacing, settled_q > k && mu_i.valid |-> !$past(mu_i.valid, k))
    `EUL_ASSERT(TauSpacing, settled_q > k && tau_i.valid |-> !$past(tau_i.valid, k))
    `EUL_ASSERT(SumsSpacing, settled_q > k && sums_i.valid |-> !$past(sums_i.valid, k))
  end

  // held lists belong to the crossing of the e/gamma list
  `EUL_ASSERT(JetTag, eg_i.valid |-> jet_q[JetHold-1].valid && jet_q[JetHold-1].tag == eg_i.tag)
  `EUL_ASSERT(MuTag, eg_i.valid |-> mu_q[MuHold-1].valid && mu_q[MuHold-1].tag == eg_i.tag)
  `EUL_ASSERT(TauTag, eg_i.valid |-> tau_q[TauHold-1].valid && tau_q[TauHold-1].tag == eg_i.tag)
  `EUL_ASSERT(SumsTag, eg_i.valid |-> sums_q[SumHold-1].valid && sums_q[SumHold-1].tag == eg_i.tag)
  `EUL_ASSERT(ScoreWithEg, score_i.valid == eg_i.valid)
  `EUL_ASSERT(ScoreTag, score_i.valid |-> score_i.tag == eg_i.tag)
  `EUL_ASSERT(EgAfterSums,
              eg_i.valid |-> !sums_i.valid && !jet_i.valid && !mu_i.valid && !tau_i.valid)

  // schedule of the outputs
  `EUL_ASSERT(VectorLatency, settled_q > 1 |-> tvec_o.valid == $past(eg_i.valid))
  // verilator lint_off TICKCOUNT
  // a long $past is fine in a simulation-only check
  `EUL_ASSERT(AlgoOnSchedule, settled_q > AlgoLatency |-> algo_o.valid == $past(eg_i.valid,
                                                                                AlgoLatency))
  `EUL_ASSERT(AlgoTag, settled_q > AlgoLatency && algo_o.valid |-> algo_o.tag == $past
                       (eg_i.tag, AlgoLatency))
  // verilator lint_on TICKCOUNT

  // table rows of a crossing are read in order, one per cycle
  `EUL_ASSERT(CondRowsDone, cond_valid && cond_row == TblRowIdxW'(TblRows - 1) |-> step_q[TblRows])
  `EUL_ASSERT(AlgoRowsDone,
              algo_valid && algo_row == TblRowIdxW'(TblRows - 1) |-> step_q[TblRows+AlgoRowLag])
  `EUL_ASSERT(CondReadTimed, settled_q > 1 |-> cond_valid == $past(cond_rd_en))
  `EUL_ASSERT(AlgoReadTimed, settled_q > 1 |-> algo_valid == $past(algo_rd_en))
  `EUL_ASSERT(TableAddr, tbl_req_i.req && tbl_req_i.addr[10] |-> tbl_req_i.addr[9:8] == 2'b00)
  `EUL_ASSERT(OneTableAnswers, !(cond_acc_valid && algo_acc_valid))

  // the engines read the kinematics of their own crossing, made from the same e/gamma objects
  `EUL_ASSERT(PairTag, settled_q > 1 && $past(cond_valid) |-> pair_tag == tvec_q.tag)
  // verilator lint_off TICKCOUNT
  for (genvar k = 0; k < NumLead; k++) begin : g_eg_same
    `EUL_ASSERT(EgListSame,
                settled_q > TEgCat - TEgSorted && eg_i.valid |-> eg_i.eg[k].cand == $past(
                    eg_list_i.eg[k], TEgCat - TEgSorted
                ))
  end
  // verilator lint_on TICKCOUNT
  `EUL_ASSERT(CopyDoneOnce, copy_done_o |=> !copy_done_o)

endmodule
