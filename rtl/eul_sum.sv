`include "eul_assert.svh"

module eul_sum
  import eul_pkg::*;
  import eul_sum_pkg::*;
#(
    // fewer column groups, jet slots and product units only for a reduced layout run
    parameter int unsigned NumBuiltGroups = NumCols / 4,
    parameter int unsigned NumBuiltJets   = JetsPerRow,
    parameter int unsigned NumBuiltAxes   = 2
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,       // assertions disable on the reset as well
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    input  tower_row_t       tower_row_i,  // ring occupancies are not summed
    // verilator lint_on UNUSEDSIGNAL
    input  jet_row_t         jet_row_i,
    input  sum_cfg_t   [1:0] cfg_i,
    output sums_t            sums_o
);

  localparam int unsigned ColSumW = TowerEtW + 2;
  localparam int unsigned NumDotLanes = 2;
  localparam int unsigned NumGroups = NumCols / 4;
  localparam int unsigned ExSteps = NumGroups / NumDotLanes;
  localparam int unsigned GrpW = ColEtW + 1;
  localparam int unsigned QuadW = ColEtW + 2;
  localparam int unsigned EtPairW = ColEtW + 3;
  localparam int unsigned ExIntW = SumExW + 1;
  localparam int unsigned OpW = DotOpW;
  localparam int unsigned SqW = 2 * OpW;
  localparam int unsigned NumCopies = 4;
  localparam int unsigned ColsPerCopy = NumCols / NumCopies;
  localparam int unsigned LastRow = NumRows - 1;
  localparam int unsigned ExSqTap = 5;
  localparam int unsigned NumThr = 8;

  // columns of the groups built, q and 32+q from the bottom of their half
  // and 31-q and 63-q from the top
  localparam logic [NumGroups-1:0] GroupsLow = NumGroups'((1 << NumBuiltGroups) - 1);
  localparam logic [NumGroups-1:0] GroupsHigh = GroupsLow << (NumGroups - NumBuiltGroups);
  localparam logic [NumCols-1:0] ColBuilt = {GroupsHigh, GroupsLow, GroupsHigh, GroupsLow};

  // column sums of both rings
  logic [  NumCols-1:0][ColSumW-1:0] col_sum_q;
  logic [NumCopies-1:0]              col_clear_q;
  logic [NumCopies-1:0]              col_en_q;
  logic [NumCopies-1:0]              col_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_clear_q <= '0;
      col_en_q    <= '0;
      col_last_q  <= '0;
    end else begin
      col_clear_q <= {NumCopies{tower_row_i.hdr.row == '0}};
      col_en_q    <= {NumCopies{tower_row_i.hdr.valid}};
      col_last_q  <= {NumCopies{tower_row_i.hdr.valid && (tower_row_i.hdr.row == RowW'(LastRow))}};
    end
  end

  // four-input add of 10-bit towers, a carry-save tree and one short adder
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCols; c++) begin
      col_sum_q[c] <= ColSumW'(tower_row_i.tower[0][c].em) +
          ColSumW'(tower_row_i.tower[0][c].had) + ColSumW'(tower_row_i.tower[1][c].em) +
          ColSumW'(tower_row_i.tower[1][c].had);
    end
  end

  // column ET over the crossing, latched for the Ex and Ey steps
  logic [NumCols-1:0][ColEtW-1:0] col_acc_q;
  logic [NumCols-1:0][ColEtW-1:0] col_lat_q;
  logic [NumCols-1:0][ColEtW-1:0] col_next;

  always_comb begin
    for (int c = 0; c < NumCols; c++) begin
      col_next[c] = (col_clear_q[c/ColsPerCopy] ? '0 : col_acc_q[c]) + ColEtW'(col_sum_q[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCols; c++) begin
      if (col_en_q[c/ColsPerCopy]) begin
        col_acc_q[c] <= col_next[c];
      end
      if (col_last_q[c/ColsPerCopy]) begin
        col_lat_q[c] <= ColBuilt[c] ? col_next[c] : '0;
      end
    end
  end

  // group steps: group q holds columns q, 63-q, 31-q and 32+q
  logic                       ex_run_q;
  logic [$clog2(ExSteps)-1:0] ex_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_run_q  <= 1'b0;
      ex_step_q <= '0;
    end else if (col_last_q[0]) begin
      ex_run_q  <= 1'b1;
      ex_step_q <= '0;
    end else if (ex_run_q) begin
      ex_step_q <= ex_step_q + 1'b1;
      if (ex_step_q == $clog2(ExSteps)'(ExSteps - 1)) begin
        ex_run_q <= 1'b0;
      end
    end
  end

  step_t                                             grp_step_q;
  logic  [$clog2(ExSteps)-1:0]                       grp_index_q;
  logic  [    NumDotLanes-1:0][GrpW-1:0]             grp_ab_q;
  logic  [    NumDotLanes-1:0][GrpW-1:0]             grp_cd_q;
  logic  [    NumDotLanes-1:0][GrpW-1:0]             grp_ac_q;
  logic  [    NumDotLanes-1:0][GrpW-1:0]             grp_bd_q;
  logic  [    NumDotLanes-1:0][     3:0][ColEtW-1:0] grp_col;

  always_comb begin
    for (int l = 0; l < NumDotLanes; l++) begin
      logic [5:0] q;
      q = 6'({ex_step_q, 1'b0}) + 6'(l);
      grp_col[l][0] = col_lat_q[q];
      grp_col[l][1] = col_lat_q[6'(63)-q];
      grp_col[l][2] = col_lat_q[6'(31)-q];
      grp_col[l][3] = col_lat_q[6'(32)+q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_step_q  <= '0;
      grp_index_q <= '0;
    end else begin
      grp_step_q.valid <= ex_run_q;
      grp_step_q.first <= ex_run_q && (ex_step_q == '0);
      grp_step_q.last  <= ex_run_q && (ex_step_q == $clog2(ExSteps)'(ExSteps - 1));
      grp_index_q      <= ex_step_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumDotLanes; l++) begin
      grp_ab_q[l] <= GrpW'(grp_col[l][0]) + GrpW'(grp_col[l][1]);
      grp_cd_q[l] <= GrpW'(grp_col[l][2]) + GrpW'(grp_col[l][3]);
      grp_ac_q[l] <= GrpW'(grp_col[l][0]) + GrpW'(grp_col[l][2]);
      grp_bd_q[l] <= GrpW'(grp_col[l][1]) + GrpW'(grp_col[l][3]);
    end
  end

  // signed group sums as magnitude and sign
  step_t                              term_step_q;
  logic  [NumDotLanes-1:0]            term_x_neg_q;
  logic  [NumDotLanes-1:0]            term_y_neg_q;
  logic  [NumDotLanes-1:0][ GrpW-1:0] term_x_mag_q;
  logic  [NumDotLanes-1:0][ GrpW-1:0] term_y_mag_q;
  logic  [NumDotLanes-1:0][  OpW-1:0] term_x_coef_q;
  logic  [NumDotLanes-1:0][  OpW-1:0] term_y_coef_q;
  logic  [NumDotLanes-1:0][QuadW-1:0] term_quad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_step_q <= '0;
    end else begin
      term_step_q <= grp_step_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumDotLanes; l++) begin
      logic [3:0] q;
      q = 4'({grp_index_q, 1'b0}) + 4'(l);
      term_x_neg_q[l] <= grp_ab_q[l] < grp_cd_q[l];
      term_x_mag_q[l]  <= (grp_ab_q[l] < grp_cd_q[l]) ? grp_cd_q[l] - grp_ab_q[l] :
          grp_ab_q[l] - grp_cd_q[l];
      term_y_neg_q[l] <= grp_ac_q[l] < grp_bd_q[l];
      term_y_mag_q[l]  <= (grp_ac_q[l] < grp_bd_q[l]) ? grp_bd_q[l] - grp_ac_q[l] :
          grp_ac_q[l] - grp_bd_q[l];
      term_x_coef_q[l] <= ColCos[q];
      term_y_coef_q[l] <= ColCos[4'(NumGroups-1)-q];
      term_quad_q[l] <= QuadW'(grp_ab_q[l]) + QuadW'(grp_cd_q[l]);
    end
  end

  // total ET
  step_t               et_pair_step_q;
  logic  [EtPairW-1:0] et_pair_q;
  logic                et_acc_last_q;
  logic  [ SumEtW-1:0] et_acc_q;
  logic  [ SumEtW-1:0] et_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_pair_step_q <= '0;
      et_acc_last_q  <= 1'b0;
    end else begin
      et_pair_step_q <= term_step_q;
      et_acc_last_q  <= et_pair_step_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    et_pair_q <= EtPairW'(term_quad_q[0]) + EtPairW'(term_quad_q[1]);
    if (et_pair_step_q.valid) begin
      et_acc_q <= (et_pair_step_q.first ? '0 : et_acc_q) + SumEtW'(et_pair_q);
    end
    if (et_acc_last_q) begin
      et_hold_q <= et_acc_q;
    end
  end

  // Ex and Ey products, the Ex unit also squares both in its free slot
  logic                                   ex_res_valid;
  logic                                   ey_res_valid;
  logic signed [     ExIntW-1:0]          ex_res;
  logic signed [     ExIntW-1:0]          ey_res;
  logic        [        OpW-1:0]          ex_mag_q;
  logic        [        OpW-1:0]          ey_mag_q;
  logic        [      ExSqTap:0]          ex_dly_q;
  logic                                   met_sq_valid;
  logic        [NumDotLanes-1:0][SqW-1:0] met_sq;
  logic                                   ey_sq_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic        [NumDotLanes-1:0][SqW-1:0] ey_sq;  // the Ey unit squares nothing
  // verilator lint_on UNUSEDSIGNAL

  eul_sum_dot #(
      .MagW    (GrpW),
      .FracW   (16),
      .IntW    (ExIntW),
      .NumSteps(ExSteps)
  ) u_dot_ex (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .term_valid_i(term_step_q.valid),
      .term_first_i(term_step_q.first),
      .term_last_i (term_step_q.last),
      .term_neg_i  (term_x_neg_q),
      .term_mag_i  (term_x_mag_q),
      .term_coef_i (term_x_coef_q),
      .sq_valid_i  (ex_dly_q[ExSqTap]),
      .sq_op_i     ({ey_mag_q, ex_mag_q}),
      .sq_valid_o  (met_sq_valid),
      .sq_o        (met_sq),
      .res_valid_o (ex_res_valid),
      .res_o       (ex_res)
  );

  if (NumBuiltAxes > 1) begin : gen_built_ey
    eul_sum_dot #(
        .MagW    (GrpW),
        .FracW   (16),
        .IntW    (ExIntW),
        .NumSteps(ExSteps)
    ) u_dot_ey (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .term_valid_i(term_step_q.valid),
        .term_first_i(term_step_q.first),
        .term_last_i (term_step_q.last),
        .term_neg_i  (term_y_neg_q),
        .term_mag_i  (term_y_mag_q),
        .term_coef_i (term_y_coef_q),
        .sq_valid_i  (1'b0),
        .sq_op_i     ('0),
        .sq_valid_o  (ey_sq_valid),
        .sq_o        (ey_sq),
        .res_valid_o (ey_res_valid),
        .res_o       (ey_res)
    );
  end else begin : gen_unbuilt_ey
    assign ey_sq_valid  = 1'b0;
    assign ey_sq        = '0;
    assign ey_res_valid = ex_res_valid;
    assign ey_res       = '0;
  end

  // The squares wait for the idle slot between two crossings' products. This
  // relies on crossings ten cycles apart, which ExSquareSlotFree checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_dly_q <= '0;
    end else begin
      ex_dly_q <= {ex_dly_q[ExSqTap-1:0], ex_res_valid};
    end
  end

  logic signed [SatW-1:0] ex_wide;
  logic signed [SatW-1:0] ey_wide;

  assign ex_wide = {ex_res[ExIntW-1], ex_res};
  assign ey_wide = {ey_res[ExIntW-1], ey_res};

  always_ff @(posedge clk_i) begin
    if (ex_res_valid) begin
      ex_mag_q <= sat_mag(ex_wide);
      ey_mag_q <= sat_mag(ey_wide);
    end
  end

  // Ex side results, collected while they are all still held
  logic        [      31:0] met2_q;
  logic        [SumEtW-1:0] et_out_q;
  logic signed [SumExW-1:0] ex_out_q;
  logic signed [SumExW-1:0] ey_out_q;

  always_ff @(posedge clk_i) begin
    if (met_sq_valid) begin
      met2_q   <= met_sq[0] + met_sq[1];
      et_out_q <= et_hold_q;
      ex_out_q <= SumExW'(ex_res);
      ey_out_q <= SumExW'(ey_res);
    end
  end

  // jet sums
  logic              mht_valid;
  tag_t              ht_tag;
  logic [SumHtW-1:0] ht;
  logic [      31:0] mht2;

  eul_sum_ht #(
      .NumBuiltJets(NumBuiltJets),
      .NumBuiltAxes(NumBuiltAxes)
  ) u_ht (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .jet_row_i(jet_row_i),
      .cfg_i    (cfg_i),
      .valid_o  (mht_valid),
      .tag_o    (ht_tag),
      .ht_o     (ht),
      .mht2_o   (mht2)
  );

  // thresholds and output
  logic [31:0] bits;

  always_comb begin
    for (int t = 0; t < NumThr; t++) begin
      bits[t]    = 32'(et_out_q) >= cfg_i[ht_tag.bank].et_thr[t];
      bits[8+t]  = 32'(ht) >= cfg_i[ht_tag.bank].ht_thr[t];
      bits[16+t] = met2_q >= cfg_i[ht_tag.bank].met2_thr[t];
      bits[24+t] = mht2 >= cfg_i[ht_tag.bank].mht2_thr[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_o <= '0;
    end else begin
      sums_o.valid <= mht_valid;
      if (mht_valid) begin
        sums_o.tag  <= ht_tag;
        sums_o.bits <= bits;
        sums_o.mht2 <= mht2;
        sums_o.met2 <= met2_q;
        sums_o.ey   <= ey_out_q;
        sums_o.ex   <= ex_out_q;
        sums_o.ht   <= ht;
        sums_o.et   <= et_out_q;
      end
    end
  end

  // input row streams
  `EUL_ASSERT_ROWS(TowerRow, tower_row_i.hdr.valid, tower_row_i.hdr.row, tower_row_i.hdr.tag)

  `EUL_SINCE_RESET(since_reset_q, 6)

  // verilator lint_off TICKCOUNT
  // the jet rows of a crossing follow its tower rows, and the sums follow both
  `EUL_ASSERT_LANDS(JetRowsFollowTowers, jet_row_i.hdr, tower_row_i.hdr, TJetRow - TCalRow)
  `EUL_ASSERT(SumsLand, (since_reset_q >= 6'(TSums - TCalRow)) |-> (sums_o.valid == $past
                        (tower_row_i.hdr.valid && (tower_row_i.hdr.row == '0), TSums - TCalRow)))
  `EUL_ASSERT(SumsTag,
              (since_reset_q >= 6'(TSums - TCalRow)) && sums_o.valid |-> (sums_o.tag == $past
              (tower_row_i.hdr.tag, TSums - TCalRow)))
  // verilator lint_on TICKCOUNT
  `EUL_ASSERT(ExSquareSlotFree, ex_dly_q[ExSqTap] |-> !term_step_q.valid)
  `EUL_ASSERT(ExEyTogether, ex_res_valid == ey_res_valid)
  `EUL_ASSERT(EySquaresNothing, !ey_sq_valid)

  // each product lane takes every other group
  if (NumBuiltGroups < NumDotLanes || NumBuiltGroups > NumGroups) begin : gen_bad_groups
    $error("eul_sum: NumBuiltGroups outside NumDotLanes to NumGroups");
  end

  if (NumBuiltAxes < 1 || NumBuiltAxes > 2) begin : gen_bad_axes
    $error("eul_sum: NumBuiltAxes outside 1 to 2");
  end

endmodule
