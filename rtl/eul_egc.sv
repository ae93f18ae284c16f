`include "eul_assert.svh"

module eul_egc
  import eul_pkg::*;
#(
    // fewer blocks only for a reduced layout run
    parameter int unsigned NumBuiltBlocks = EgPerRow
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tower_row_t       row_i,
    input  egc_cfg_t   [1:0] cfg_i,
    output eg_row_t          row_o
);

  localparam int unsigned Latency = TEgcRow - TCalRow;
  localparam int unsigned NumStages = 8;
  localparam int unsigned NumGroups = 8;
  localparam int unsigned GroupCols = NumCols / NumGroups;
  localparam int unsigned PairW = TowerEtW + 1;
  localparam int unsigned QuadW = TowerEtW + 2;
  localparam int unsigned MidW = TowerEtW + 3;

  if (NumBuiltBlocks < 1 || NumBuiltBlocks > EgPerRow) begin : gen_bad_blocks
    $error("eul_egc: NumBuiltBlocks outside 1 to EgPerRow");
  end

  if (Latency != NumStages + 2) begin : gen_bad_latency
    $error("eul_egc: pipeline depth does not match the row schedule");
  end

  typedef logic [TowerEtW-1:0] et_t;
  typedef logic [PairW-1:0] pair_t;
  typedef logic [QuadW-1:0] quad_t;
  typedef logic [MidW-1:0] mid_t;

  typedef struct packed {
    row_hdr_t   hdr;
    logic [8:0] had_mult;
    logic [7:0] iso_frac;
  } ctl_t;

  // row k in full, ring 2k-1 and the e + h of ring 2k-2 from row k-1
  tower_t [1:0][NumCols-1:0] mid_q;
  pair_t [NumCols-1:0] top_sum_q;
  et_t [NumCols-1:0] top_em_q;
  et_t [NumCols-1:0] top_had_q;

  always_ff @(posedge clk_i) begin
    mid_q <= row_i.tower;
    for (int unsigned c = 0; c < NumCols; c++) begin
      top_sum_q[c] <= pair_t'(mid_q[0][c].em) + pair_t'(mid_q[0][c].had);
      top_em_q[c]  <= mid_q[1][c].em;
      top_had_q[c] <= mid_q[1][c].had;
    end
  end

  // occupancy is for the jet finder
  logic unused_occ;
  assign unused_occ = ^row_i.occ;

  // crossing edges and seed threshold, one copy per group of columns
  logic [NumGroups-1:0] first_q;
  logic [NumGroups-1:0] last_q;
  et_t [NumGroups-1:0] seed_thr_q;
  ctl_t mid_ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q    <= '0;
      last_q     <= '0;
      seed_thr_q <= '0;
      mid_ctl_q  <= '0;
    end else begin
      first_q            <= {NumGroups{row_i.hdr.row == '0}};
      last_q             <= {NumGroups{row_i.hdr.row == row_t'(NumRows - 1)}};
      seed_thr_q         <= {NumGroups{cfg_i[row_i.hdr.tag.bank].seed_thr}};
      mid_ctl_q.hdr      <= row_i.hdr;
      mid_ctl_q.had_mult <= 9'(cfg_i[row_i.hdr.tag.bank].had_frac) + 9'd64;
      mid_ctl_q.iso_frac <= cfg_i[row_i.hdr.tag.bank].iso_frac;
    end
  end

  // header and cut constants follow the row
  ctl_t [NumStages-1:0] ctl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= {ctl_q[NumStages-2:0], mid_ctl_q};
    end
  end

  // rings 2k-1 to 2k+3 around row k, zero outside the crossing
  et_t [5:1][NumCols-1:0] em;
  et_t [5:1][NumCols-1:0] had;
  pair_t [NumCols-1:0] top_sum;

  always_comb begin
    for (int unsigned c = 0; c < NumCols; c++) begin
      em[1][c]   = first_q[c/GroupCols] ? '0 : top_em_q[c];
      had[1][c]  = first_q[c/GroupCols] ? '0 : top_had_q[c];
      top_sum[c] = first_q[c/GroupCols] ? '0 : top_sum_q[c];
      em[2][c]   = mid_q[0][c].em;
      had[2][c]  = mid_q[0][c].had;
      em[3][c]   = mid_q[1][c].em;
      had[3][c]  = mid_q[1][c].had;
      em[4][c]   = last_q[c/GroupCols] ? '0 : row_i.tower[0][c].em;
      had[4][c]  = last_q[c/GroupCols] ? '0 : row_i.tower[0][c].had;
      em[5][c]   = last_q[c/GroupCols] ? '0 : row_i.tower[1][c].em;
      had[5][c]  = last_q[c/GroupCols] ? '0 : row_i.tower[1][c].had;
    end
  end

  // seeds above threshold, above earlier and not below later neighbours
  logic [1:0][NumCols-1:0] seed_d;
  logic [1:0][NumCols-1:0] seed_q;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned c = 0; c < NumCols; c++) begin
        automatic int unsigned cm = (c + NumCols - 1) % NumCols;
        automatic int unsigned cp = (c + 1) % NumCols;
        automatic et_t e = em[2+p][c];
        seed_d[p][c] = (e > seed_thr_q[c/GroupCols])
                     && (e > em[1+p][cm]) && (e > em[1+p][c]) && (e > em[1+p][cp])
                     && (e > em[2+p][cm]) && (e >= em[2+p][cp])
                     && (e >= em[3+p][cm]) && (e >= em[3+p][c]) && (e >= em[3+p][cp]);
      end
    end
  end

  // ring pairs (2k-1, 2k), (2k, 2k+1), (2k+1, 2k+2) and the two outer rings of the 5x5
  pair_t [2:0][NumCols-1:0] em_pair_q;
  pair_t [2:0][NumCols-1:0] had_pair_q;
  pair_t [1:0][NumCols-1:0] outer0_q;

  always_ff @(posedge clk_i) begin
    seed_q <= seed_d;
    for (int unsigned c = 0; c < NumCols; c++) begin
      for (int unsigned a = 0; a < 3; a++) begin
        em_pair_q[a][c]  <= pair_t'(em[1+a][c]) + pair_t'(em[2+a][c]);
        had_pair_q[a][c] <= pair_t'(had[1+a][c]) + pair_t'(had[2+a][c]);
      end
      outer0_q[0][c] <= top_sum[c];
      outer0_q[1][c] <= pair_t'(em[5][c]) + pair_t'(had[5][c]);
    end
  end

  // e + h of rings 2k-1 to 2k+2
  quad_t [1:0][NumCols-1:0] inner1_q;
  mid_t [NumCols-1:0] inner2_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCols; c++) begin
      inner1_q[0][c] <= quad_t'(em_pair_q[0][c]) + quad_t'(had_pair_q[0][c]);
      inner1_q[1][c] <= quad_t'(em_pair_q[2][c]) + quad_t'(had_pair_q[2][c]);
      inner2_q[c]    <= mid_t'(inner1_q[0][c]) + mid_t'(inner1_q[1][c]);
    end
  end

  // clusters and cuts, one unit per 2x2 block
  logic [EgPerRow-1:0] pass;
  logic [EgPerRow-1:0] ring;
  logic [EgPerRow-1:0] col;
  logic [EgPerRow-1:0][EgEtW-1:0] et;

  for (genvar j = 0; j < EgPerRow; j++) begin : gen_blk
    logic [1:0][1:0] blk_seed;
    pair_t [2:0][3:0] blk_em_pair;
    pair_t [2:0][3:0] blk_had_pair;
    pair_t [1:0][5:0] blk_outer;
    mid_t [5:0] blk_inner;

    for (genvar p = 0; p < 2; p++) begin : gen_seed
      assign blk_seed[p] = seed_q[p][2*j+1:2*j];
    end

    for (genvar l = 0; l < 4; l++) begin : gen_pair
      for (genvar a = 0; a < 3; a++) begin : gen_ring
        assign blk_em_pair[a][l]  = em_pair_q[a][(2*j+NumCols-1+l)%NumCols];
        assign blk_had_pair[a][l] = had_pair_q[a][(2*j+NumCols-1+l)%NumCols];
      end
    end

    for (genvar l = 0; l < 6; l++) begin : gen_iso
      for (genvar p = 0; p < 2; p++) begin : gen_ring
        assign blk_outer[p][l] = outer0_q[p][(2*j+NumCols-2+l)%NumCols];
      end
      assign blk_inner[l] = inner2_q[(2*j+NumCols-2+l)%NumCols];
    end

    if (j < NumBuiltBlocks) begin : gen_built
      eul_egc_blk u_blk (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .seed_i    (blk_seed),
          .em_pair_i (blk_em_pair),
          .had_pair_i(blk_had_pair),
          .outer_i   (blk_outer),
          .inner_i   (blk_inner),
          .had_mult_i(ctl_q[2].had_mult),
          .iso_frac_i(ctl_q[4].iso_frac),
          .valid_i   (ctl_q[5].hdr.valid),
          .pass_o    (pass[j]),
          .ring_o    (ring[j]),
          .col_o     (col[j]),
          .et_o      (et[j])
      );
    end else begin : gen_unbuilt
      assign pass[j] = 1'b0;
      assign ring[j] = 1'b0;
      assign col[j]  = 1'b0;
      assign et[j]   = '0;
    end
  end

  // candidate row
  eg_row_t row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
    end else begin
      row_q.hdr <= ctl_q[NumStages-1].hdr;
      for (int unsigned j = 0; j < EgPerRow; j++) begin
        if (pass[j] && ctl_q[NumStages-1].hdr.valid) begin
          row_q.cand[j].valid <= 1'b1;
          row_q.cand[j].eta   <= {ctl_q[NumStages-1].hdr.row, ring[j]};
          row_q.cand[j].phi   <= {5'(j), col[j]};
          row_q.cand[j].et    <= et[j];
        end else begin
          row_q.cand[j] <= '0;
        end
      end
    end
  end

  assign row_o = row_q;

  // rows of a crossing arrive back to back with one tag
  `EUL_ASSERT_ROWS(Row, row_i.hdr.valid, row_i.hdr.row, row_i.hdr.tag)

  // each row leaves exactly Latency cycles after it arrived
  `EUL_SINCE_RESET(since_reset_q, 4)
  `EUL_ASSERT_LANDS(RowLatency, row_o.hdr, row_i.hdr, Latency)

endmodule
