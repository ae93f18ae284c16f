`include "eul_assert.svh"

module eul_tau
  import eul_pkg::*;
(
    input  logic           clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic           rst_ni,     // assertions disable on the reset as well
    // verilator lint_on SYNCASYNCNET
    input  st_row_t        st_row_i,
    input  st_vec_t        st_cur_i,
    input  st_vec_t        st_prev_i,
    input  tau_cfg_t [1:0] cfg_i,
    output tau_row_t       row_o
);

  localparam int unsigned Latency = TTauRow - TStRow;
  localparam int unsigned NumStages = 5;
  localparam int PadDepth = int'(Latency) - 1 - int'(NumStages);
  localparam int unsigned NumCopies = 4;
  localparam int unsigned ColsPerCopy = NumStCols / NumCopies;
  localparam int unsigned LastRow = NumRows - 1;
  localparam int unsigned Col3W = StEtW + 2;
  localparam int unsigned SumW = StEtW + 4;
  localparam int unsigned IsoW = StEtW + 3;
  localparam int unsigned ProdW = TauEtW + 8;

  typedef logic [StEtW-1:0] st_t;
  typedef logic [Col3W-1:0] col3_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [TauEtW-1:0] et_t;
  typedef logic [IsoW-1:0] iso_t;
  typedef logic [ProdW-1:0] prod_t;

  typedef struct packed {
    row_hdr_t   hdr;
    logic [7:0] iso_frac;
  } ctl_t;

  function automatic int unsigned wrap(input int j);
    return unsigned'((j + NumStCols) % NumStCols);
  endfunction

  // header of the row on st_cur_i, with its crossing edges and seed threshold
  ctl_t                 row_ctl_q;
  logic [NumCopies-1:0] first_q;
  logic [NumCopies-1:0] last_q;
  st_t  [NumCopies-1:0] thr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_ctl_q <= '0;
      first_q   <= '0;
      last_q    <= '0;
      thr_q     <= '0;
    end else begin
      row_ctl_q.hdr      <= st_row_i.hdr;
      row_ctl_q.iso_frac <= cfg_i[st_row_i.hdr.tag.bank].iso_frac;
      first_q            <= {NumCopies{st_row_i.hdr.row == '0}};
      last_q             <= {NumCopies{st_row_i.hdr.row == row_t'(LastRow)}};
      thr_q              <= {NumCopies{cfg_i[st_row_i.hdr.tag.bank].seed_thr}};
    end
  end

  // header and isolation fraction follow the row
  ctl_t [NumStages-1:0] ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= {ctl_q[NumStages-2:0], row_ctl_q};
    end
  end

  // rows above and below, zero outside the crossing
  st_vec_t next_row;
  st_vec_t prev_row;

  always_comb begin
    for (int j = 0; j < NumStCols; j++) begin
      next_row[j] = last_q[j/ColsPerCopy] ? '0 : st_row_i.st[j];
      prev_row[j] = first_q[j/ColsPerCopy] ? '0 : st_prev_i[j];
    end
  end

  // Each compare against the row below is kept and read, inverted, as the compare of the next row
  // against its row above, which relies on the rows of a crossing arriving back to back. Row 0
  // ignores the kept compares, because its row above reads zero and the threshold compare covers it.
  logic [2:0][NumStCols-1:0] below_ge;
  logic [2:0][NumStCols-1:0] below_ge_q;
  logic [NumStCols-1:0] west_gt;

  always_comb begin
    for (int j = 0; j < NumStCols; j++) begin
      west_gt[j] = st_cur_i[j] > st_cur_i[wrap(j-1)];
      for (int d = 0; d < 3; d++) begin
        below_ge[d][j] = st_cur_i[j] >= next_row[wrap(j+d-1)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    below_ge_q <= below_ge;
  end

  // seeds above threshold, above earlier and not below later neighbours
  logic [NumStCols-1:0] seed;

  always_comb begin
    for (int j = 0; j < NumStCols; j++) begin
      logic above_gt;
      logic later_ge;
      above_gt = first_q[j/ColsPerCopy];
      if (!above_gt) begin
        above_gt = 1'b1;
        for (int d = 0; d < 3; d++) begin
          above_gt &= !below_ge_q[2-d][wrap(j+d-1)];
        end
      end
      later_ge = !west_gt[wrap(j+1)] && (&{below_ge[2][j], below_ge[1][j], below_ge[0][j]});
      seed[j]  = (st_cur_i[j] > thr_q[j/ColsPerCopy]) && above_gt && west_gt[j] && later_ge;
    end
  end

  // seeds, the larger of the rows above and below, three-row column sums
  logic    [NumStCols-1:0] seed1_q;
  st_vec_t                 cur1_q;
  st_vec_t                 vert1_q;
  col3_t   [NumStCols-1:0] col1_q;

  always_ff @(posedge clk_i) begin
    seed1_q <= seed;
    cur1_q  <= st_cur_i;
    for (int j = 0; j < NumStCols; j++) begin
      vert1_q[j] <= (prev_row[j] >= next_row[j]) ? prev_row[j] : next_row[j];
      col1_q[j]  <= col3_t'(prev_row[j]) + col3_t'(st_cur_i[j]) + col3_t'(next_row[j]);
    end
  end

  // one lane per column pair, taking the odd column when it holds the seed
  logic [TausPerRow-1:0] seed2_q;
  logic [TausPerRow-1:0] col2_q;
  st_t  [TausPerRow-1:0] centre2_q;
  st_t  [TausPerRow-1:0] vert2_q;
  st_t  [TausPerRow-1:0] horiz2_q;
  sum_t [TausPerRow-1:0] sum2_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < TausPerRow; m++) begin
      automatic int unsigned even = 2 * m;
      automatic int unsigned odd = 2 * m + 1;
      automatic logic right = seed1_q[odd];
      automatic st_t west = right ? cur1_q[even] : cur1_q[wrap(even-1)];
      automatic st_t east = right ? cur1_q[wrap(odd+1)] : cur1_q[odd];
      automatic col3_t outer = right ? col1_q[wrap(odd+1)] : col1_q[wrap(even-1)];
      seed2_q[m]   <= seed1_q[even] | seed1_q[odd];
      col2_q[m]    <= right;
      centre2_q[m] <= right ? cur1_q[odd] : cur1_q[even];
      vert2_q[m]   <= right ? vert1_q[odd] : vert1_q[even];
      horiz2_q[m]  <= (west >= east) ? west : east;
      sum2_q[m]    <= sum_t'(col1_q[even]) + sum_t'(col1_q[odd]) + sum_t'(outer);
    end
  end

  // largest edge neighbour
  logic [TausPerRow-1:0] seed3_q;
  logic [TausPerRow-1:0] col3_q;
  st_t  [TausPerRow-1:0] centre3_q;
  st_t  [TausPerRow-1:0] edge3_q;
  sum_t [TausPerRow-1:0] sum3_q;

  always_ff @(posedge clk_i) begin
    seed3_q   <= seed2_q;
    col3_q    <= col2_q;
    centre3_q <= centre2_q;
    sum3_q    <= sum2_q;
    for (int m = 0; m < TausPerRow; m++) begin
      edge3_q[m] <= (vert2_q[m] >= horiz2_q[m]) ? vert2_q[m] : horiz2_q[m];
    end
  end

  // tau ET
  logic [TausPerRow-1:0] seed4_q;
  logic [TausPerRow-1:0] col4_q;
  et_t  [TausPerRow-1:0] et4_q;
  sum_t [TausPerRow-1:0] sum4_q;

  always_ff @(posedge clk_i) begin
    seed4_q <= seed3_q;
    col4_q  <= col3_q;
    sum4_q  <= sum3_q;
    for (int m = 0; m < TausPerRow; m++) begin
      et4_q[m] <= et_t'(centre3_q[m]) + et_t'(edge3_q[m]);
    end
  end

  // isolation energy and iso_frac times ET
  sum_t  [TausPerRow-1:0] iso;
  logic  [TausPerRow-1:0] seed5_q;
  logic  [TausPerRow-1:0] col5_q;
  et_t   [TausPerRow-1:0] et5_q;
  iso_t  [TausPerRow-1:0] iso5_q;
  prod_t [TausPerRow-1:0] prod5_q;

  always_comb begin
    for (int m = 0; m < TausPerRow; m++) begin
      iso[m] = sum4_q[m] - sum_t'(et4_q[m]);
    end
  end

  always_ff @(posedge clk_i) begin
    seed5_q <= seed4_q;
    col5_q  <= col4_q;
    et5_q   <= et4_q;
    for (int m = 0; m < TausPerRow; m++) begin
      iso5_q[m]  <= iso_t'(iso[m]);
      prod5_q[m] <= prod_t'(ctl_q[3].iso_frac) * prod_t'(et4_q[m]);
    end
  end

  // isolation cut and slots
  tau_row_t out_q[PadDepth];
  tau_row_t slot_row;

  always_comb begin
    slot_row.hdr = ctl_q[NumStages-1].hdr;
    for (int m = 0; m < TausPerRow; m++) begin
      slot_row.tau[m] = '0;
      if (ctl_q[NumStages-1].hdr.valid && seed5_q[m]) begin
        slot_row.tau[m].valid = 1'b1;
        slot_row.tau[m].iso   = {iso5_q[m], 6'b0} <= prod5_q[m];
        slot_row.tau[m].eta   = ctl_q[NumStages-1].hdr.row;
        slot_row.tau[m].phi   = {4'(m), col5_q[m]};
        slot_row.tau[m].et    = et5_q[m];
      end
    end
  end

  // pad to the tau row slot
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

  assign row_o = out_q[PadDepth-1];

  if (PadDepth < 1) begin : gen_depth_check
    $error("tau pipeline is deeper than the tau row slot");
  end

  // input and output row streams
  `EUL_ASSERT_ROWS(Row, st_row_i.hdr.valid, st_row_i.hdr.row, st_row_i.hdr.tag)
  `EUL_ASSERT_ROWS(OutRow, row_o.hdr.valid, row_o.hdr.row, row_o.hdr.tag)

  // output slot
  `EUL_SINCE_RESET(since_reset_q, 3)
  `EUL_ASSERT_LANDS(RowLands, row_o.hdr, st_row_i.hdr, Latency)

  // the kept compares were made against the row now on st_cur_i
  `EUL_ASSERT(CurFollowsRow, row_ctl_q.hdr.valid && !first_q[0] |-> st_cur_i == $past(st_row_i.st))

  // seeds and isolation energy
  logic [ NumStCols-1:0] seed_rotated;
  logic [TausPerRow-1:0] iso_high;

  assign seed_rotated = {seed1_q[0], seed1_q[NumStCols-1:1]};

  always_comb begin
    for (int m = 0; m < TausPerRow; m++) begin
      iso_high[m] = iso[m][SumW-1];
    end
  end

  `EUL_ASSERT(SeedNotPaired, ctl_q[0].hdr.valid |-> ((seed1_q & seed_rotated) == '0))
  `EUL_ASSERT(IsolationFits, ctl_q[3].hdr.valid |-> ((iso_high & seed4_q) == '0))

endmodule
