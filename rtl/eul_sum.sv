`include "eul_assert.svh"

module eul_sum
  import eul_pkg::*;
(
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
  localparam int unsigned NumBins = NumStCols;
  localparam int unsigned BinW = JetEtW + 4;
  localparam int unsigned HtGrpW = BinW + 1;
  localparam int unsigned NumHtGroups = 8;
  localparam int unsigned HtSteps = NumHtGroups / NumDotLanes;
  localparam int unsigned HtIntW = SumHtW + 1;
  localparam int unsigned OpW = 16;
  localparam int unsigned SqW = 2 * OpW;
  localparam int unsigned NumCopies = 4;
  localparam int unsigned ColsPerCopy = NumCols / NumCopies;
  localparam int unsigned LastRow = NumRows - 1;
  localparam int unsigned ExSqTap = 5;
  localparam int unsigned NumThr = 8;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } step_t;

  // magnitude of sat16(x >>> 4), 0 to 32768
  function automatic logic [OpW-1:0] sat_mag(input logic signed [HtIntW-1:0] x);
    logic signed [HtIntW-1:0] y;
    y = x >>> 4;
    if (y > signed'(HtIntW'(32767))) begin
      return OpW'(32767);
    end else if (y < signed'(-HtIntW'(32768))) begin
      return OpW'(32768);
    end else if (y < 0) begin
      return OpW'(-y);
    end
    return OpW'(y);
  endfunction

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
        col_lat_q[c] <= col_next[c];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_dly_q <= '0;
    end else begin
      ex_dly_q <= {ex_dly_q[ExSqTap-1:0], ex_res_valid};
    end
  end

  logic signed [HtIntW-1:0] ex_wide;
  logic signed [HtIntW-1:0] ey_wide;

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

  // thresholds and output
  logic [31:0] bits;

  always_comb begin
    for (int t = 0; t < NumThr; t++) begin
      bits[t]    = 32'(et_out_q) >= cfg_i[ht_tag_hold_q.bank].et_thr[t];
      bits[8+t]  = 32'(ht_hold_q) >= cfg_i[ht_tag_hold_q.bank].ht_thr[t];
      bits[16+t] = met2_q >= cfg_i[ht_tag_hold_q.bank].met2_thr[t];
      bits[24+t] = mht2_q >= cfg_i[ht_tag_hold_q.bank].mht2_thr[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_o <= '0;
    end else begin
      sums_o.valid <= mht_valid_q;
      if (mht_valid_q) begin
        sums_o.tag  <= ht_tag_hold_q;
        sums_o.bits <= bits;
        sums_o.mht2 <= mht2_q;
        sums_o.met2 <= met2_q;
        sums_o.ey   <= ey_out_q;
        sums_o.ex   <= ex_out_q;
        sums_o.ht   <= ht_hold_q;
        sums_o.et   <= et_out_q;
      end
    end
  end

  // input row streams
  `EUL_ASSERT(TowerRowInRange, tower_row_i.hdr.valid |-> (tower_row_i.hdr.row < RowW'(NumRows)))
  `EUL_ASSERT(TowerRowInStart, $rose(tower_row_i.hdr.valid) |-> (tower_row_i.hdr.row == '0))
  `EUL_ASSERT(
      TowerRowInStep,
      tower_row_i.hdr.valid && (tower_row_i.hdr.row != RowW'(LastRow)) |=> tower_row_i.hdr.valid && (tower_row_i.hdr.row == $past
      (tower_row_i.hdr.row) + RowW'(1)) && (tower_row_i.hdr.tag == $past(tower_row_i.hdr.tag)))
  `EUL_ASSERT(
      TowerRowInWrap,
      tower_row_i.hdr.valid && (tower_row_i.hdr.row == RowW'(LastRow)) |=> !tower_row_i.hdr.valid || (tower_row_i.hdr.row == '0))
  `EUL_ASSERT(JetRowInRange, jet_row_i.hdr.valid |-> (jet_row_i.hdr.row < RowW'(NumRows)))
  `EUL_ASSERT(JetRowInStart, $rose(jet_row_i.hdr.valid) |-> (jet_row_i.hdr.row == '0))
  `EUL_ASSERT(
      JetRowInStep,
      jet_row_i.hdr.valid && (jet_row_i.hdr.row != RowW'(LastRow)) |=> jet_row_i.hdr.valid && (jet_row_i.hdr.row == $past
      (jet_row_i.hdr.row) + RowW'(1)) && (jet_row_i.hdr.tag == $past(jet_row_i.hdr.tag)))
  `EUL_ASSERT(
      JetRowInWrap,
      jet_row_i.hdr.valid && (jet_row_i.hdr.row == RowW'(LastRow)) |=> !jet_row_i.hdr.valid || (jet_row_i.hdr.row == '0))

  // a jet sits in its own slot
  for (genvar m = 0; m < JetsPerRow; m++) begin : gen_slot_check
    `EUL_ASSERT(
        JetInSlot,
        jet_row_i.hdr.valid && jet_row_i.jet[m].valid |-> (jet_row_i.jet[m].phi[4:1] == 4'(m)))
  end

`ifndef SYNTHESIS
  // the landing checks look back only as far as the reset
  logic [5:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end
`endif

  // verilator lint_off TICKCOUNT
  // the jet rows of a crossing follow its tower rows, and the sums follow both
  `EUL_ASSERT(JetRowsFollowTowers,
              (since_reset_q >= 6'(TJetRow - TCalRow)) |-> (jet_row_i.hdr == $past
              (tower_row_i.hdr, TJetRow - TCalRow)))
  `EUL_ASSERT(SumsLand, (since_reset_q >= 6'(TSums - TCalRow)) |-> (sums_o.valid == $past
                        (tower_row_i.hdr.valid && (tower_row_i.hdr.row == '0), TSums - TCalRow)))
  `EUL_ASSERT(SumsTag,
              (since_reset_q >= 6'(TSums - TCalRow)) && sums_o.valid |-> (sums_o.tag == $past
              (tower_row_i.hdr.tag, TSums - TCalRow)))
  // verilator lint_on TICKCOUNT
  `EUL_ASSERT(ExSquareSlotFree, ex_dly_q[ExSqTap] |-> !term_step_q.valid)
  `EUL_ASSERT(HtSquareSlotFree, ht_sq_req_q |-> !hterm_step_q.valid)
  `EUL_ASSERT(ExEyTogether, ex_res_valid == ey_res_valid)
  `EUL_ASSERT(HtxHtyTogether, htx_res_valid == hty_res_valid)
  `EUL_ASSERT(SquaresOnOneUnit, !ey_sq_valid && !hty_sq_valid)

endmodule
