`include "eul_assert.svh"

module eul_jet
  import eul_pkg::*;
#(
    // fewer super-tower columns only for a reduced layout run
    parameter int unsigned NumBuiltStCols = NumStCols
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,     // assertions disable on the reset as well
    // verilator lint_on SYNCASYNCNET
    input  tower_row_t       row_i,
    input  jet_cfg_t   [1:0] cfg_i,
    output st_row_t          st_row_o,
    output st_vec_t          st_cur_o,
    output st_vec_t          st_prev_o,
    output jet_row_t         jet_row_o
);

  localparam int unsigned ColSumW = TowerEtW + 2;
  localparam int unsigned RowOccW = OccW + 1;
  localparam int unsigned PairW = StEtW + 1;
  localparam int unsigned CenW = StEtW + 2;
  localparam int unsigned HalfW = StEtW + 3;
  localparam int unsigned WinW = StEtW + 4;
  localparam int unsigned PairOccW = RowOccW + 1;
  localparam int unsigned WinOccW = RowOccW + 2;
  localparam int unsigned PuW = 10;
  localparam int unsigned DiffW = WinW + 1;
  localparam int unsigned NumCopies = 4;
  localparam int unsigned ColsPerCopy = NumStCols / NumCopies;
  localparam int unsigned LastRow = NumRows - 1;
  localparam int unsigned JetDepth = 8;
  localparam int unsigned PadDepth = TJetRow - TCalRow - JetDepth;

  typedef logic [NumStCols-1:0][PairW-1:0] pair_vec_t;
  typedef logic [NumStCols-1:0][CenW-1:0] cen_vec_t;

  function automatic int unsigned wrap(input int j);
    return unsigned'((j + NumStCols) % NumStCols);
  endfunction

  if (NumBuiltStCols < 1 || NumBuiltStCols > NumStCols) begin : gen_bad_cols
    $error("eul_jet: NumBuiltStCols outside 1 to NumStCols");
  end

  // towers of the columns built
  tower_t [1:0][NumCols-1:0] tower;

  for (genvar c = 0; c < NumCols; c++) begin : gen_col
    if (c < 2 * NumBuiltStCols) begin : gen_built
      assign tower[0][c] = row_i.tower[0][c];
      assign tower[1][c] = row_i.tower[1][c];
    end else begin : gen_unbuilt
      assign tower[0][c] = '0;
      assign tower[1][c] = '0;
    end
  end

  // column sums of both rings
  row_hdr_t                            col_hdr_q;
  logic     [NumCols-1:0][ColSumW-1:0] col_sum_q;
  logic     [RowOccW-1:0]              col_occ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_hdr_q <= '0;
    end else begin
      col_hdr_q <= row_i.hdr;
    end
  end

  // four-input add of 10-bit towers, a carry-save tree and one short adder
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCols; c++) begin
      col_sum_q[c] <= ColSumW'(tower[0][c].em) + ColSumW'(tower[0][c].had) +
          ColSumW'(tower[1][c].em) + ColSumW'(tower[1][c].had);
    end
    col_occ_q <= RowOccW'(row_i.occ[0]) + RowOccW'(row_i.occ[1]);
  end

  // super-towers
  row_hdr_t               st_hdr_q;
  st_vec_t                st_q;
  logic     [RowOccW-1:0] st_occ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_hdr_q <= '0;
    end else begin
      st_hdr_q <= col_hdr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumStCols; j++) begin
      st_q[j] <= StEtW'(col_sum_q[2*j]) + StEtW'(col_sum_q[2*j+1]);
    end
    st_occ_q <= col_occ_q;
  end

  assign st_row_o.hdr = st_hdr_q;
  assign st_row_o.st  = st_q;

  // line buffer: st_q is row i+1 while cur_q is row i
  row_hdr_t                 cur_hdr_q;
  st_vec_t                  cur_q;
  st_vec_t                  prev1_q;
  st_vec_t                  prev2_q;
  logic     [  RowOccW-1:0] cur_occ_q;
  logic     [  RowOccW-1:0] prev1_occ_q;
  logic     [  RowOccW-1:0] prev2_occ_q;
  logic     [NumCopies-1:0] use_next_q;
  logic     [NumCopies-1:0] use_prev1_q;
  logic     [NumCopies-1:0] use_prev2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_hdr_q   <= '0;
      use_next_q  <= '0;
      use_prev1_q <= '0;
      use_prev2_q <= '0;
    end else begin
      cur_hdr_q   <= st_hdr_q;
      use_next_q  <= {NumCopies{st_hdr_q.row != RowW'(LastRow)}};
      use_prev1_q <= {NumCopies{st_hdr_q.row >= RowW'(1)}};
      use_prev2_q <= {NumCopies{st_hdr_q.row >= RowW'(2)}};
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q       <= st_q;
    prev1_q     <= cur_q;
    prev2_q     <= prev1_q;
    cur_occ_q   <= st_occ_q;
    prev1_occ_q <= cur_occ_q;
    prev2_occ_q <= prev1_occ_q;
  end

  assign st_cur_o  = cur_q;
  assign st_prev_o = prev1_q;

  // vertical pairs, rows outside the crossing read as zero
  row_hdr_t                 pair_hdr_q;
  logic      [         2:0] pair_rows_q;
  logic                     pair_first_q;
  logic                     pair_last_q;
  pair_vec_t                pair_hi_q;
  pair_vec_t                pair_mid_q;
  pair_vec_t                pair_lo_q;
  logic      [PairOccW-1:0] pair_occ_hi_q;
  logic      [PairOccW-1:0] pair_occ_lo_q;

  st_vec_t                  next_row;
  st_vec_t                  prev1_row;
  st_vec_t                  prev2_row;

  always_comb begin
    for (int j = 0; j < NumStCols; j++) begin
      next_row[j]  = use_next_q[j/ColsPerCopy] ? st_q[j] : '0;
      prev1_row[j] = use_prev1_q[j/ColsPerCopy] ? prev1_q[j] : '0;
      prev2_row[j] = use_prev2_q[j/ColsPerCopy] ? prev2_q[j] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_hdr_q   <= '0;
      pair_rows_q  <= '0;
      pair_first_q <= 1'b0;
      pair_last_q  <= 1'b0;
    end else begin
      pair_hdr_q   <= cur_hdr_q;
      pair_rows_q  <= 3'd1 + 3'(use_next_q[0]) + 3'(use_prev1_q[0]) + 3'(use_prev2_q[0]);
      pair_first_q <= !use_prev1_q[0];
      pair_last_q  <= !use_next_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumStCols; j++) begin
      pair_hi_q[j]  <= PairW'(next_row[j]) + PairW'(cur_q[j]);
      pair_mid_q[j] <= PairW'(cur_q[j]) + PairW'(prev1_row[j]);
      pair_lo_q[j]  <= PairW'(prev1_row[j]) + PairW'(prev2_row[j]);
    end
    pair_occ_hi_q <= (use_next_q[0] ? PairOccW'(st_occ_q) : '0) + PairOccW'(cur_occ_q);
    pair_occ_lo_q <= (use_prev1_q[0] ? PairOccW'(prev1_occ_q) : '0) +
        (use_prev2_q[0] ? PairOccW'(prev2_occ_q) : '0);
  end

  // central sums of rows i+1, i, i-1 and four-row column sums
  row_hdr_t                 cen_hdr_q;
  logic     [          2:0] cen_rows_q;
  logic     [NumCopies-1:0] cen_first_q;
  logic     [NumCopies-1:0] cen_last_q;
  cen_vec_t                 cen_hi_q;
  cen_vec_t                 cen_mid_q;
  cen_vec_t                 cen_lo_q;
  cen_vec_t                 col4_q;
  logic     [  WinOccW-1:0] win_occ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cen_hdr_q   <= '0;
      cen_rows_q  <= '0;
      cen_first_q <= '0;
      cen_last_q  <= '0;
    end else begin
      cen_hdr_q   <= pair_hdr_q;
      cen_rows_q  <= pair_rows_q;
      cen_first_q <= {NumCopies{pair_first_q}};
      cen_last_q  <= {NumCopies{pair_last_q}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumStCols; j++) begin
      cen_hi_q[j]  <= CenW'(pair_hi_q[j]) + CenW'(pair_hi_q[wrap(j+1)]);
      cen_mid_q[j] <= CenW'(pair_mid_q[j]) + CenW'(pair_mid_q[wrap(j+1)]);
      cen_lo_q[j]  <= CenW'(pair_lo_q[j]) + CenW'(pair_lo_q[wrap(j+1)]);
      col4_q[j]    <= CenW'(pair_hi_q[j]) + CenW'(pair_lo_q[j]);
    end
    win_occ_q <= WinOccW'(pair_occ_hi_q) + WinOccW'(pair_occ_lo_q);
  end

  // local maximum of the central sum
  row_hdr_t                            peak_hdr_q;
  logic     [          2:0]            peak_rows_q;
  logic     [          3:0]            peak_bin_q;
  logic     [NumStCols-1:0]            peak_q;
  logic     [NumStCols-1:0][HalfW-1:0] half_q;
  logic     [NumStCols-1:0]            peak;

  always_comb begin
    for (int j = 0; j < NumStCols; j++) begin
      logic [CenW-1:0] c;
      logic earlier;
      logic later;
      c = cen_mid_q[j];
      earlier = (c > cen_mid_q[wrap(j-1)]) &&
          (cen_first_q[j/ColsPerCopy] ||
           ((c > cen_lo_q[wrap(j-1)]) && (c > cen_lo_q[j]) && (c > cen_lo_q[wrap(j+1)])));
      later = (c >= cen_mid_q[wrap(j+1)]) &&
          (cen_last_q[j/ColsPerCopy] ||
           ((c >= cen_hi_q[wrap(j-1)]) && (c >= cen_hi_q[j]) && (c >= cen_hi_q[wrap(j+1)])));
      peak[j] = (c != '0) && earlier && later;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_hdr_q  <= '0;
      peak_rows_q <= '0;
      peak_bin_q  <= '0;
    end else begin
      peak_hdr_q  <= cen_hdr_q;
      peak_rows_q <= cen_rows_q;
      peak_bin_q  <= ((win_occ_q >> 5) > WinOccW'(15)) ? 4'd15 : 4'(win_occ_q >> 5);
    end
  end

  always_ff @(posedge clk_i) begin
    peak_q <= peak;
    for (int j = 0; j < NumStCols; j++) begin
      half_q[j] <= HalfW'(col4_q[j]) + HalfW'(col4_q[wrap(j+1)]);
    end
  end

  // window sums and pile-up
  row_hdr_t                           win_hdr_q;
  logic     [NumStCols-1:0]           win_peak_q;
  logic     [NumStCols-1:0][WinW-1:0] win_q;
  logic     [      PuW-1:0]           pu_q;
  logic     [          7:0]           density;

  assign density = cfg_i[peak_hdr_q.tag.bank].pu_density[peak_bin_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_hdr_q <= '0;
      pu_q      <= '0;
    end else begin
      win_hdr_q <= peak_hdr_q;
      case (peak_rows_q)
        3'd2:    pu_q <= PuW'({density, 1'b0});
        3'd3:    pu_q <= PuW'(density) + PuW'({density, 1'b0});
        default: pu_q <= {density, 2'b00};
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    win_peak_q <= peak_q;
    for (int j = 0; j < NumStCols; j++) begin
      win_q[j] <= WinW'(half_q[wrap(j-1)]) + WinW'(half_q[wrap(j+1)]);
    end
  end

  // pile-up subtraction and clamp
  row_hdr_t                             et_hdr_q;
  logic     [NumStCols-1:0]             et_peak_q;
  logic     [NumStCols-1:0][JetEtW-1:0] et_q;
  logic     [NumCopies-1:0][JetEtW-1:0] thr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_hdr_q <= '0;
      thr_q    <= '0;
    end else begin
      et_hdr_q <= win_hdr_q;
      thr_q    <= {NumCopies{cfg_i[win_hdr_q.tag.bank].jet_thr}};
    end
  end

  logic [NumStCols-1:0][DiffW-1:0] diff;

  always_comb begin
    for (int j = 0; j < NumStCols; j++) begin
      diff[j] = DiffW'(win_q[j]) - DiffW'(pu_q);
    end
  end

  always_ff @(posedge clk_i) begin
    et_peak_q <= win_peak_q;
    for (int j = 0; j < NumStCols; j++) begin
      if (diff[j][DiffW-1]) begin
        et_q[j] <= '0;
      end else if (diff[j][DiffW-2:JetEtW] != '0) begin
        et_q[j] <= '1;
      end else begin
        et_q[j] <= diff[j][JetEtW-1:0];
      end
    end
  end

  // threshold and slots
  jet_row_t out_q[PadDepth];
  jet_row_t slot_row;

  always_comb begin
    slot_row.hdr = et_hdr_q;
    for (int m = 0; m < JetsPerRow; m++) begin
      logic [1:0] hit;
      for (int h = 0; h < 2; h++) begin
        hit[h] = et_hdr_q.valid && et_peak_q[2*m+h] && (et_q[2*m+h] >= thr_q[(2*m)/ColsPerCopy]);
      end
      slot_row.jet[m] = '0;
      if (hit[0]) begin
        slot_row.jet[m].valid = 1'b1;
        slot_row.jet[m].eta   = et_hdr_q.row;
        slot_row.jet[m].phi   = 5'(2 * m);
        slot_row.jet[m].et    = et_q[2*m];
      end else if (hit[1]) begin
        slot_row.jet[m].valid = 1'b1;
        slot_row.jet[m].eta   = et_hdr_q.row;
        slot_row.jet[m].phi   = 5'(2 * m + 1);
        slot_row.jet[m].et    = et_q[2*m+1];
      end
    end
  end

  // pad to the jet row slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < PadDepth; d++) begin
        out_q[d] <= '0;
      end
    end else begin
      out_q[0] <= slot_row;
      for (int d = 1; d < PadDepth; d++) begin
        out_q[d] <= out_q[d-1];
      end
    end
  end

  assign jet_row_o = out_q[PadDepth-1];

  if (PadDepth < 1) begin : gen_depth_check
    $error("jet pipeline is deeper than the jet row slot");
  end

  // input row stream
  `EUL_ASSERT_ROWS(Row, row_i.hdr.valid, row_i.hdr.row, row_i.hdr.tag)

  // output slots
  `EUL_SINCE_RESET(since_reset_q, 6)
  `EUL_ASSERT_LANDS(StRowLands, st_row_o.hdr, row_i.hdr, TStRow - TCalRow)
  // fourteen-deep history is simulation only
  // verilator lint_off TICKCOUNT
  `EUL_ASSERT_LANDS(JetRowLands, jet_row_o.hdr, row_i.hdr, TJetRow - TCalRow)
  // verilator lint_on TICKCOUNT
  `EUL_ASSERT(PeakNotPaired, et_hdr_q.valid |-> ((et_peak_q & (et_peak_q >> 1)) == '0))

endmodule
