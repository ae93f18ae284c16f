`include "eul_assert.svh"

module eul_sum_ht
  import eul_pkg::*;
  import eul_sum_pkg::*;
#(
    // fewer jet slots and product units only for a reduced layout run
    parameter int unsigned NumBuiltJets = JetsPerRow,
    parameter int unsigned NumBuiltAxes = 2
) (
    input  logic                  clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,     // assertions disable on the reset as well
    // verilator lint_on SYNCASYNCNET
    input  jet_row_t              jet_row_i,
    // verilator lint_off UNUSEDSIGNAL
    input  sum_cfg_t [       1:0] cfg_i,      // only the jet threshold is read here
    // verilator lint_on UNUSEDSIGNAL
    output logic                  valid_o,
    output tag_t                  tag_o,
    output logic     [SumHtW-1:0] ht_o,
    output logic     [      31:0] mht2_o
);

  localparam int unsigned NumDotLanes = 2;
  localparam int unsigned NumBins = NumStCols;
  localparam int unsigned BinW = JetEtW + 4;
  localparam int unsigned HtGrpW = BinW + 1;
  localparam int unsigned NumHtGroups = 8;
  localparam int unsigned HtSteps = NumHtGroups / NumDotLanes;
  localparam int unsigned HtIntW = SatW;
  localparam int unsigned OpW = DotOpW;
  localparam int unsigned SqW = 2 * OpW;
  localparam int unsigned NumCopies = 4;
  localparam int unsigned LastRow = NumRows - 1;

  localparam int unsigned JetStride = JetsPerRow / NumBuiltJets;

  // jets that enter the jet sums
  step_t                              jet_step_q;
  logic  [ NumCopies-1:0]             jet_clear_q;
  tag_t                               jet_tag_q;
  logic  [JetsPerRow-1:0][JetEtW-1:0] jet_et_q;
  logic  [JetsPerRow-1:0]             jet_odd_q;
  logic  [    JetEtW-1:0]             ht_jet_thr;

  assign ht_jet_thr = cfg_i[jet_row_i.hdr.tag.bank].ht_jet_thr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_step_q  <= '0;
      jet_clear_q <= '0;
      jet_tag_q   <= '0;
    end else begin
      jet_step_q.valid <= jet_row_i.hdr.valid;
      jet_step_q.first <= jet_row_i.hdr.valid && (jet_row_i.hdr.row == '0);
      jet_step_q.last  <= jet_row_i.hdr.valid && (jet_row_i.hdr.row == RowW'(LastRow));
      jet_clear_q      <= {NumCopies{jet_row_i.hdr.row == '0}};
      jet_tag_q        <= jet_row_i.hdr.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < JetsPerRow; m++) begin
      jet_et_q[m]  <= (jet_row_i.jet[m].valid && (jet_row_i.jet[m].et >= ht_jet_thr)) ?
          jet_row_i.jet[m].et : '0;
      jet_odd_q[m] <= jet_row_i.jet[m].phi[0];
    end

    // Slots built are spread evenly around phi, so that every HTx and HTy
    // group still compares bins on both of its sides. The others hold zero.
    for (int g = 0; g < NumBuiltJets; g++) begin
      for (int k = 1; k < JetStride; k++) begin
        jet_et_q[JetStride*g+k] <= '0;
      end
    end
  end

  // ET per jet angle m = phi + 1
  logic [NumBins-1:0][  BinW-1:0] bin_q;
  logic [NumBins-1:0][JetEtW-1:0] bin_add;
  logic                           bin_last_q;
  tag_t                           ht_tag_q;

  always_comb begin
    for (int b = 0; b < NumBins; b++) begin
      if (b % 2 == 1) begin
        bin_add[b] = jet_odd_q[(b-1)/2] ? '0 : jet_et_q[(b-1)/2];
      end else begin
        bin_add[b] = jet_odd_q[(b/2+JetsPerRow-1)%JetsPerRow] ?
            jet_et_q[(b/2+JetsPerRow-1)%JetsPerRow] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_last_q <= 1'b0;
      ht_tag_q   <= '0;
    end else begin
      bin_last_q <= jet_step_q.last;
      if (jet_step_q.last) begin
        ht_tag_q <= jet_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jet_step_q.valid) begin
      for (int b = 0; b < NumBins; b++) begin
        bin_q[b] <= (jet_clear_q[b/(NumBins/NumCopies)] ? '0 : bin_q[b]) + BinW'(bin_add[b]);
      end
    end
  end

  // HT on an adder tree
  step_t                          tree1_step_q;
  step_t                          tree2_step_q;
  step_t                          tree3_step_q;
  step_t                          tree4_step_q;
  logic  [       7:0][  JetEtW:0] tree1_q;
  logic  [       3:0][JetEtW+1:0] tree2_q;
  logic  [       1:0][JetEtW+2:0] tree3_q;
  logic  [JetEtW+3:0]             tree4_q;
  logic                           ht_acc_last_q;
  logic  [SumHtW-1:0]             ht_acc_q;
  logic  [SumHtW-1:0]             ht_hold_q;
  tag_t                           ht_tag_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree1_step_q  <= '0;
      tree2_step_q  <= '0;
      tree3_step_q  <= '0;
      tree4_step_q  <= '0;
      ht_acc_last_q <= 1'b0;
      ht_tag_hold_q <= '0;
    end else begin
      tree1_step_q  <= jet_step_q;
      tree2_step_q  <= tree1_step_q;
      tree3_step_q  <= tree2_step_q;
      tree4_step_q  <= tree3_step_q;
      ht_acc_last_q <= tree4_step_q.last;
      if (ht_acc_last_q) begin
        ht_tag_hold_q <= ht_tag_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 8; t++) begin
      tree1_q[t] <= (JetEtW + 1)'(jet_et_q[2*t]) + (JetEtW + 1)'(jet_et_q[2*t+1]);
    end
    for (int t = 0; t < 4; t++) begin
      tree2_q[t] <= (JetEtW + 2)'(tree1_q[2*t]) + (JetEtW + 2)'(tree1_q[2*t+1]);
    end
    for (int t = 0; t < 2; t++) begin
      tree3_q[t] <= (JetEtW + 3)'(tree2_q[2*t]) + (JetEtW + 3)'(tree2_q[2*t+1]);
    end
    tree4_q <= (JetEtW + 4)'(tree3_q[0]) + (JetEtW + 4)'(tree3_q[1]);
    if (tree4_step_q.valid) begin
      ht_acc_q <= (tree4_step_q.first ? '0 : ht_acc_q) + SumHtW'(tree4_q);
    end
    if (ht_acc_last_q) begin
      ht_hold_q <= ht_acc_q;
    end
  end

  // HTx and HTy groups: p and 32-p against 16-p and 16+p, shifted by 8 for HTy
  logic [NumHtGroups-1:0][HtGrpW-1:0] hgrp_ax_q;
  logic [NumHtGroups-1:0][HtGrpW-1:0] hgrp_bx_q;
  logic [NumHtGroups-1:0][HtGrpW-1:0] hgrp_ay_q;
  logic [NumHtGroups-1:0][HtGrpW-1:0] hgrp_by_q;

  always_ff @(posedge clk_i) begin
    if (bin_last_q) begin
      hgrp_ax_q[0] <= HtGrpW'(bin_q[0]);
      hgrp_bx_q[0] <= HtGrpW'(bin_q[16]);
      hgrp_ay_q[0] <= HtGrpW'(bin_q[8]);
      hgrp_by_q[0] <= HtGrpW'(bin_q[24]);
      for (int p = 1; p < NumHtGroups; p++) begin
        hgrp_ax_q[p] <= HtGrpW'(bin_q[p]) + HtGrpW'(bin_q[32-p]);
        hgrp_bx_q[p] <= HtGrpW'(bin_q[16-p]) + HtGrpW'(bin_q[16+p]);
        hgrp_ay_q[p] <= HtGrpW'(bin_q[8+p]) + HtGrpW'(bin_q[8-p]);
        hgrp_by_q[p] <= HtGrpW'(bin_q[24-p]) + HtGrpW'(bin_q[24+p]);
      end
    end
  end

  logic                       ht_run_q;
  logic [$clog2(HtSteps)-1:0] ht_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_run_q  <= 1'b0;
      ht_step_q <= '0;
    end else if (bin_last_q) begin
      ht_run_q  <= 1'b1;
      ht_step_q <= '0;
    end else if (ht_run_q) begin
      ht_step_q <= ht_step_q + 1'b1;
      if (ht_step_q == $clog2(HtSteps)'(HtSteps - 1)) begin
        ht_run_q <= 1'b0;
      end
    end
  end

  step_t                                           hterm_step_q;
  logic  [NumDotLanes-1:0]                         hterm_x_neg_q;
  logic  [NumDotLanes-1:0]                         hterm_y_neg_q;
  logic  [NumDotLanes-1:0][HtGrpW-1:0]             hterm_x_mag_q;
  logic  [NumDotLanes-1:0][HtGrpW-1:0]             hterm_y_mag_q;
  logic  [NumDotLanes-1:0][   OpW-1:0]             hterm_coef_q;
  logic  [NumDotLanes-1:0][       3:0][HtGrpW-1:0] hterm_sel;

  always_comb begin
    for (int l = 0; l < NumDotLanes; l++) begin
      logic [2:0] p;
      p = 3'({ht_step_q, 1'b0}) + 3'(l);
      hterm_sel[l][0] = hgrp_ax_q[p];
      hterm_sel[l][1] = hgrp_bx_q[p];
      hterm_sel[l][2] = hgrp_ay_q[p];
      hterm_sel[l][3] = hgrp_by_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hterm_step_q <= '0;
    end else begin
      hterm_step_q.valid <= ht_run_q;
      hterm_step_q.first <= ht_run_q && (ht_step_q == '0);
      hterm_step_q.last  <= ht_run_q && (ht_step_q == $clog2(HtSteps)'(HtSteps - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumDotLanes; l++) begin
      hterm_x_neg_q[l] <= hterm_sel[l][0] < hterm_sel[l][1];
      hterm_x_mag_q[l] <= (hterm_sel[l][0] < hterm_sel[l][1]) ? hterm_sel[l][1] - hterm_sel[l][0] :
          hterm_sel[l][0] - hterm_sel[l][1];
      hterm_y_neg_q[l] <= hterm_sel[l][2] < hterm_sel[l][3];
      hterm_y_mag_q[l] <= (hterm_sel[l][2] < hterm_sel[l][3]) ? hterm_sel[l][3] - hterm_sel[l][2] :
          hterm_sel[l][2] - hterm_sel[l][3];
      hterm_coef_q[l] <= JetCos[4'({ht_step_q, 1'b0})+4'(l)];
    end
  end

  // HTx and HTy products, the HTx unit also squares both in its free slot
  logic                                   htx_res_valid;
  logic                                   hty_res_valid;
  logic signed [     HtIntW-1:0]          htx_res;
  logic signed [     HtIntW-1:0]          hty_res;
  logic        [        OpW-1:0]          htx_mag_q;
  logic        [        OpW-1:0]          hty_mag_q;
  logic                                   ht_sq_req_q;
  logic                                   mht_sq_valid;
  logic        [NumDotLanes-1:0][SqW-1:0] mht_sq;
  logic                                   hty_sq_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic        [NumDotLanes-1:0][SqW-1:0] hty_sq;  // the HTy unit squares nothing
  // verilator lint_on UNUSEDSIGNAL

  eul_sum_dot #(
      .MagW    (HtGrpW),
      .FracW   (15),
      .IntW    (HtIntW),
      .NumSteps(HtSteps)
  ) u_dot_htx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .term_valid_i(hterm_step_q.valid),
      .term_first_i(hterm_step_q.first),
      .term_last_i (hterm_step_q.last),
      .term_neg_i  (hterm_x_neg_q),
      .term_mag_i  (hterm_x_mag_q),
      .term_coef_i (hterm_coef_q),
      .sq_valid_i  (ht_sq_req_q),
      .sq_op_i     ({hty_mag_q, htx_mag_q}),
      .sq_valid_o  (mht_sq_valid),
      .sq_o        (mht_sq),
      .res_valid_o (htx_res_valid),
      .res_o       (htx_res)
  );

  if (NumBuiltAxes > 1) begin : gen_built_hty
    eul_sum_dot #(
        .MagW    (HtGrpW),
        .FracW   (15),
        .IntW    (HtIntW),
        .NumSteps(HtSteps)
    ) u_dot_hty (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .term_valid_i(hterm_step_q.valid),
        .term_first_i(hterm_step_q.first),
        .term_last_i (hterm_step_q.last),
        .term_neg_i  (hterm_y_neg_q),
        .term_mag_i  (hterm_y_mag_q),
        .term_coef_i (hterm_coef_q),
        .sq_valid_i  (1'b0),
        .sq_op_i     ('0),
        .sq_valid_o  (hty_sq_valid),
        .sq_o        (hty_sq),
        .res_valid_o (hty_res_valid),
        .res_o       (hty_res)
    );
  end else begin : gen_unbuilt_hty
    assign hty_sq_valid  = 1'b0;
    assign hty_sq        = '0;
    assign hty_res_valid = htx_res_valid;
    assign hty_res       = '0;
  end

  // The squares use the idle slot before the next crossing's products, which
  // relies on crossings ten cycles apart (HtSquareSlotFree).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_sq_req_q <= 1'b0;
    end else begin
      ht_sq_req_q <= htx_res_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (htx_res_valid) begin
      htx_mag_q <= sat_mag(htx_res);
      hty_mag_q <= sat_mag(hty_res);
    end
  end

  logic        mht_valid_q;
  logic [31:0] mht2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mht_valid_q <= 1'b0;
    end else begin
      mht_valid_q <= mht_sq_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mht_sq_valid) begin
      mht2_q <= mht_sq[0] + mht_sq[1];
    end
  end

  assign valid_o = mht_valid_q;
  assign tag_o   = ht_tag_hold_q;
  assign ht_o    = ht_hold_q;
  assign mht2_o  = mht2_q;

  // input row stream
  `EUL_ASSERT_ROWS(JetRow, jet_row_i.hdr.valid, jet_row_i.hdr.row, jet_row_i.hdr.tag)

  // a jet sits in its own slot
  for (genvar m = 0; m < JetsPerRow; m++) begin : gen_slot_check
    `EUL_ASSERT(
        JetInSlot,
        jet_row_i.hdr.valid && jet_row_i.jet[m].valid |-> (jet_row_i.jet[m].phi[4:1] == 4'(m)))
  end

  `EUL_ASSERT(HtSquareSlotFree, ht_sq_req_q |-> !hterm_step_q.valid)
  `EUL_ASSERT(HtxHtyTogether, htx_res_valid == hty_res_valid)
  `EUL_ASSERT(HtySquaresNothing, !hty_sq_valid)

  if (NumBuiltJets < 1 || JetsPerRow % NumBuiltJets != 0) begin : gen_bad_jets
    $error("eul_sum_ht: NumBuiltJets does not divide JetsPerRow");
  end

  if (NumBuiltAxes < 1 || NumBuiltAxes > 2) begin : gen_bad_axes
    $error("eul_sum_ht: NumBuiltAxes outside 1 to 2");
  end

endmodule
