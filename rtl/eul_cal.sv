`include "eul_assert.svh"

module eul_cal
  import eul_pkg::*;
#(
    // fewer columns only for a reduced layout run
    parameter int unsigned NumBuiltCols = NumCols
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    // the latency assertions keep a history that sees the reset as data
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // track and muon words are taken by other units
    input  lnk_row_t         row_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cal_cfg_t   [1:0] cfg_i,
    input  tbl_req_t         tbl_req_i,
    output tbl_rsp_t         tbl_rsp_o,
    input  logic             copy_i,
    output logic             copy_done_o,
    output logic             clear_done_o,
    output tower_row_t       row_o
);

  localparam int unsigned NumStages = TCalRow - TLnkRow;
  localparam int unsigned CodeW = EtCodeW;
  localparam int unsigned LinW = LinEtW;
  localparam int unsigned GainW = 8;
  localparam int unsigned ProdW = LinW + GainW;
  localparam int unsigned GainShift = 6;
  localparam int unsigned MaskRowW = 256;
  localparam int unsigned PuW = 16;
  localparam int unsigned NumBins = 16;
  localparam int unsigned BinW = 4;
  localparam int unsigned GroupW = 8;
  localparam int unsigned NumGroups = NumCols / GroupW;
  localparam int unsigned GroupCntW = $clog2(GroupW + 1);
  localparam int unsigned HalfCntW = GroupCntW + 2;
  // threshold and gain copies, so that none drives more than 32 towers
  localparam int unsigned NumThrCopies = 8;
  localparam int unsigned NumGainCopies = 2;
  localparam int unsigned ThrSpan = NumCols / NumThrCopies * 2;
  localparam int unsigned GainSpan = NumCols / NumGainCopies;
  localparam logic [TowerEtW-1:0] EtMax = '1;

  typedef struct packed {
    logic [CodeW-1:0] had;
    logic [CodeW-1:0] em;
  } code_t;

  typedef logic [1:0][NumCols-1:0] code_grid_t;

  typedef struct packed {
    logic [GainW-1:0] had;
    logic [GainW-1:0] em;
  } gain_t;

  function automatic logic [TowerEtW-1:0] gain_et(logic [LinW-1:0] lin, logic [GainW-1:0] gain);
    // verilator lint_off UNUSEDSIGNAL
    // bits below unity gain are dropped
    logic [ProdW-1:0] prod;
    // verilator lint_on UNUSEDSIGNAL
    logic [TowerEtW-1:0] et;
    prod = ProdW'(lin) * ProdW'(gain);
    if (|prod[ProdW-1:GainShift+TowerEtW]) begin
      et = EtMax;
    end else begin
      et = prod[GainShift+:TowerEtW];
    end
    return et;
  endfunction

  if (NumBuiltCols < 1 || NumBuiltCols > NumCols) begin : gen_bad_cols
    $error("eul_cal: NumBuiltCols outside 1 to NumCols");
  end

  // tables
  logic [MaskRowW-1:0] mask_row;
  logic [1:0][MaskRowW-1:0] pu_row;
  row_hdr_t [NumStages-1:0] hdr_q;

  eul_cal_tbl u_tbl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tbl_req_i   (tbl_req_i),
      .tbl_rsp_o   (tbl_rsp_o),
      .copy_i      (copy_i),
      .copy_done_o (copy_done_o),
      .clear_done_o(clear_done_o),
      .mask_re_i   (row_i.hdr.valid),
      .mask_bank_i (row_i.hdr.tag.bank),
      .mask_row_i  (row_i.hdr.row),
      .mask_o      (mask_row),
      .pu_re_i     (hdr_q[3].valid),
      .pu_bank_i   (hdr_q[3].tag.bank),
      .pu_row_i    (hdr_q[3].row),
      .pu_o        (pu_row)
  );

  // row headers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q <= '0;
    end else begin
      hdr_q <= {hdr_q[NumStages-2:0], row_i.hdr};
    end
  end

  // stage 0: codes and threshold
  payload_t [NumCols-1:0] cal_word;
  code_t [1:0][NumCols-1:0] code0_q;
  logic [NumThrCopies-1:0][CodeW-1:0] thr0_q;

  for (genvar c = 0; c < NumCols; c++) begin : gen_col
    if (c < NumBuiltCols) begin : gen_built
      assign cal_word[c] = row_i.cal[c];
    end else begin : gen_unbuilt
      assign cal_word[c] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCols; c++) begin
      code0_q[0][c] <= cal_word[c][15:0];
      code0_q[1][c] <= cal_word[c][31:16];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr0_q <= '0;
    end else begin
      thr0_q <= {NumThrCopies{cfg_i[row_i.hdr.tag.bank].occ_thr}};
    end
  end

  // stage 1: masks and occupancy
  code_t [1:0][NumCols-1:0] code1_q;
  code_grid_t occ1_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < NumCols; c++) begin
        logic masked;
        logic [CodeW-1:0] thr;
        masked = mask_row[4*c+2*p] || mask_row[4*c+2*p+1];
        thr = thr0_q[(2*c+p)/ThrSpan];
        occ1_q[p][c]  <= !masked && ((code0_q[p][c].em > thr) || (code0_q[p][c].had > thr));
        code1_q[p][c] <= masked ? '0 : code0_q[p][c];
      end
    end
  end

  // stages 2 and 3: occupancy count in groups
  code_t [1:0][NumCols-1:0] code2_q, code3_q;
  logic [1:0][NumGroups-1:0][GroupCntW-1:0] group2_q;
  logic [1:0][1:0][HalfCntW-1:0] half3_q;

  always_ff @(posedge clk_i) begin
    code2_q <= code1_q;
    code3_q <= code2_q;
    for (int p = 0; p < 2; p++) begin
      for (int g = 0; g < NumGroups; g++) begin
        logic [GroupCntW-1:0] sum;
        sum = '0;
        for (int i = 0; i < GroupW; i++) begin
          sum = sum + GroupCntW'(occ1_q[p][GroupW*g+i]);
        end
        group2_q[p][g] <= sum;
      end
      for (int h = 0; h < 2; h++) begin
        logic [HalfCntW-1:0] sum;
        sum = '0;
        for (int g = 0; g < NumGroups / 2; g++) begin
          sum = sum + HalfCntW'(group2_q[p][NumGroups/2*h+g]);
        end
        half3_q[p][h] <= sum;
      end
    end
  end

  // stage 4: decode, ring occupancy and bin, gains of the row
  logic [1:0][NumCols-1:0][1:0][LinW-1:0] lin4_q;
  logic [1:0][OccW-1:0] occ4_q;
  logic [1:0][BinW-1:0] bin4_q;
  gain_t [NumGainCopies-1:0][1:0] gain4_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      logic [OccW-1:0] occ;
      for (int c = 0; c < NumCols; c++) begin
        lin4_q[p][c][0] <= code_to_et(code3_q[p][c].em);
        lin4_q[p][c][1] <= code_to_et(code3_q[p][c].had);
      end
      occ = OccW'(half3_q[p][0]) + OccW'(half3_q[p][1]);
      occ4_q[p] <= occ;
      bin4_q[p] <= occ[OccW-1] ? BinW'(NumBins - 1) : occ[BinW+1:2];
    end
  end

  gain_t [1:0] row_gain;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [4:0] ring;
      ring = {hdr_q[3].row, 1'b0} + 5'(p);
      row_gain[p].em = cfg_i[hdr_q[3].tag.bank].em_gain[ring];
      row_gain[p].had = cfg_i[hdr_q[3].tag.bank].had_gain[ring];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain4_q <= '0;
    end else begin
      for (int k = 0; k < NumGainCopies; k++) begin
        gain4_q[k] <= row_gain;
      end
    end
  end

  // stage 5: gain and pile-up value of the bin
  tower_t [1:0][NumCols-1:0] et5_q;
  logic [1:0][OccW-1:0] occ5_q;
  logic [1:0][PuW-1:0] pu5_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < NumCols; c++) begin
        gain_t gain;
        gain = gain4_q[c/GainSpan][p];
        et5_q[p][c].em  <= gain_et(lin4_q[p][c][0], gain.em);
        et5_q[p][c].had <= gain_et(lin4_q[p][c][1], gain.had);
      end
      pu5_q[p] <= pu_row[p][PuW*bin4_q[p]+:PuW];
    end
    occ5_q <= occ4_q;
  end

  // stage 6: pile-up subtraction
  tower_t [1:0][NumCols-1:0] tower6_q;
  logic [1:0][OccW-1:0] occ6_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < NumCols; c++) begin
        logic [TowerEtW-1:0] pu_em, pu_had;
        pu_em  = TowerEtW'(pu5_q[p][7:0]);
        pu_had = TowerEtW'(pu5_q[p][15:8]);
        tower6_q[p][c].em  <= (et5_q[p][c].em > pu_em) ? et5_q[p][c].em - pu_em : '0;
        tower6_q[p][c].had <= (et5_q[p][c].had > pu_had) ? et5_q[p][c].had - pu_had : '0;
      end
    end
    occ6_q <= occ5_q;
  end

  assign row_o.hdr   = hdr_q[NumStages-1];
  assign row_o.occ   = occ6_q;
  assign row_o.tower = tower6_q;

  `EUL_SINCE_RESET(since_reset_q, 4)

  // verilator lint_off TICKCOUNT
  // a row held over the unit latency, in simulation only
  `EUL_ASSERT_LANDS(RowLands, row_o.hdr, row_i.hdr, NumStages)
  // verilator lint_on TICKCOUNT
  `EUL_ASSERT_ROWS(Row, row_i.hdr.valid, row_i.hdr.row, row_i.hdr.tag)
  `EUL_ASSERT(OccInRange,
              row_o.hdr.valid |-> row_o.occ[0] <= OccW'(NumCols) && row_o.occ[1] <= OccW'(NumCols))

endmodule
