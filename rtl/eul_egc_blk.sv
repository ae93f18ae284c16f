`include "eul_assert.svh"

module eul_egc_blk
  import eul_pkg::*;
(
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // seeds of rings 2k, 2k+1 by columns 2j, 2j+1, stage 1
    input  logic [      1:0][         1:0]             seed_i,
    // ring pairs (2k-1, 2k), (2k, 2k+1), (2k+1, 2k+2) of columns 2j-1 to 2j+2, stage 1
    input  logic [      2:0][         3:0][TowerEtW:0] em_pair_i,
    input  logic [      2:0][         3:0][TowerEtW:0] had_pair_i,
    // e + h of rings 2k-2 and 2k+3 of columns 2j-2 to 2j+3, stage 1
    input  logic [      1:0][         5:0][TowerEtW:0] outer_i,
    // e + h of rings 2k-1 to 2k+2 of columns 2j-2 to 2j+3, stage 3
    input  logic [      5:0][TowerEtW+2:0]             inner_i,
    input  logic [      8:0]                           had_mult_i,
    // stage 5 constant
    input  logic [      7:0]                           iso_frac_i,
    // row valid at stage 6, for checks only
    input  logic                                       valid_i,
    // result, stage 7
    output logic                                       pass_o,
    output logic                                       ring_o,
    output logic                                       col_o,
    output logic [EgEtW-1:0]                           et_o
);

  localparam int unsigned PairW = TowerEtW + 1;
  localparam int unsigned InnerW = TowerEtW + 3;
  localparam int unsigned EhW = EgEtW + 1;
  localparam int unsigned HadProdW = EgEtW + 9;
  localparam int unsigned IsoProdW = EgEtW + 8;
  localparam int unsigned SumW = TowerEtW + 6;

  typedef logic [PairW-1:0] pair_t;
  typedef logic [InnerW-1:0] inner_t;
  typedef logic [EgEtW-1:0] et_t;
  typedef logic [EhW-1:0] eh_t;
  typedef logic [HadProdW-1:0] had_prod_t;
  typedef logic [IsoProdW-1:0] iso_prod_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic signed [SumW:0] signed_sum_t;

  // seed position in the block
  logic seed;
  logic ring;
  logic col;

  assign seed = |seed_i;
  assign ring = seed_i[1][0] | seed_i[1][1];
  assign col  = seed_i[0][1] | seed_i[1][1];

  logic [6:1] seed_q;
  logic [7:1] ring_q;
  logic [7:1] col_q;

  always_ff @(posedge clk_i) begin
    seed_q <= {seed_q[5:1], seed};
    ring_q <= {ring_q[6:1], ring};
    col_q  <= {col_q[6:1], col};
  end

  // the four windows: Q0, Q1 on ring pair ring + 1, Q2, Q3 on ring pair ring
  pair_t [1:0][2:0] em_sel;
  pair_t [1:0][2:0] had_sel;
  et_t [3:0] em_quad_d;
  et_t [3:0] had_quad_d;
  et_t [3:0] em_quad_q;
  et_t [3:0] had_quad_q;

  always_comb begin
    for (int unsigned a = 0; a < 2; a++) begin
      for (int unsigned c = 0; c < 3; c++) begin
        em_sel[a][c]  = em_pair_i[a+ring][c+col];
        had_sel[a][c] = had_pair_i[a+ring][c+col];
      end
    end
    em_quad_d[0]  = et_t'(em_sel[1][1]) + et_t'(em_sel[1][2]);
    em_quad_d[1]  = et_t'(em_sel[1][0]) + et_t'(em_sel[1][1]);
    em_quad_d[2]  = et_t'(em_sel[0][1]) + et_t'(em_sel[0][2]);
    em_quad_d[3]  = et_t'(em_sel[0][0]) + et_t'(em_sel[0][1]);
    had_quad_d[0] = et_t'(had_sel[1][1]) + et_t'(had_sel[1][2]);
    had_quad_d[1] = et_t'(had_sel[1][0]) + et_t'(had_sel[1][1]);
    had_quad_d[2] = et_t'(had_sel[0][1]) + et_t'(had_sel[0][2]);
    had_quad_d[3] = et_t'(had_sel[0][0]) + et_t'(had_sel[0][1]);
  end

  always_ff @(posedge clk_i) begin
    em_quad_q  <= em_quad_d;
    had_quad_q <= had_quad_d;
  end

  // outer ring of the 5x5 on the seed's side, five columns in two pairs and a single
  pair_t [5:0] outer;
  logic [1:0][PairW:0] outer_half1_q;
  pair_t outer_last1_q;

  assign outer = outer_i[ring];

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      outer_half1_q[h] <= (PairW + 1)'(outer[2*h+col]) + (PairW + 1)'(outer[2*h+1+col]);
    end
    outer_last1_q <= outer[4+col];
  end

  // cluster is the first window with the largest EM sum
  logic [2:0][3:0] ge;
  logic [3:0] win;
  et_t em_d;
  et_t had_d;
  et_t em2_q;
  et_t had2_q;
  logic [PairW+1:0] outer_four2_q;
  pair_t outer_last2_q;

  always_comb begin
    ge = '0;
    for (int unsigned a = 0; a < 3; a++) begin
      for (int unsigned b = a + 1; b < 4; b++) begin
        ge[a][b] = em_quad_q[a] >= em_quad_q[b];
      end
    end
    win[0] = ge[0][1] & ge[0][2] & ge[0][3];
    win[1] = ~ge[0][1] & ge[1][2] & ge[1][3];
    win[2] = ~ge[0][2] & ~ge[1][2] & ge[2][3];
    win[3] = ~ge[0][3] & ~ge[1][3] & ~ge[2][3];
    em_d   = '0;
    had_d  = '0;
    for (int unsigned q = 0; q < 4; q++) begin
      em_d |= em_quad_q[q] & {EgEtW{win[q]}};
      had_d |= had_quad_q[q] & {EgEtW{win[q]}};
    end
  end

  always_ff @(posedge clk_i) begin
    em2_q         <= em_d;
    had2_q        <= had_d;
    outer_four2_q <= (PairW + 2)'(outer_half1_q[0]) + (PairW + 2)'(outer_half1_q[1]);
    outer_last2_q <= outer_last1_q;
  end

  // cluster e + h and (64 + had_frac) E, inner rings of the 5x5 in two pairs and a single
  et_t em3_q;
  eh_t eh3_q;
  had_prod_t had_prod3_q;
  logic [PairW+2:0] outer3_q;
  logic [1:0][InnerW:0] inner_half3_q;
  inner_t inner_last3_q;

  always_ff @(posedge clk_i) begin
    em3_q       <= em2_q;
    eh3_q       <= eh_t'(em2_q) + eh_t'(had2_q);
    had_prod3_q <= had_prod_t'(had_mult_i) * had_prod_t'(em2_q);
    outer3_q    <= (PairW + 3)'(outer_four2_q) + (PairW + 3)'(outer_last2_q);
    for (int unsigned h = 0; h < 2; h++) begin
      inner_half3_q[h] <= (InnerW + 1)'(inner_i[2*h+col_q[2]]) + (InnerW + 1)'(inner_i[2*h+1+col_q[2]]);
    end
    inner_last3_q <= inner_i[4+col_q[2]];
  end

  // hadronic cut, 64 H <= had_frac E taken as 64 (E + H) <= (64 + had_frac) E
  et_t  em4_q;
  eh_t  eh4_q;
  logic had_ok4_q;
  sum_t inner_four4_q;
  sum_t rest4_q;

  always_ff @(posedge clk_i) begin
    em4_q         <= em3_q;
    eh4_q         <= eh3_q;
    had_ok4_q     <= had_prod_t'({eh3_q, 6'b0}) <= had_prod3_q;
    inner_four4_q <= sum_t'(inner_half3_q[0]) + sum_t'(inner_half3_q[1]);
    rest4_q       <= sum_t'(inner_last3_q) + sum_t'(outer3_q);
  end

  // 5x5 without the cluster, in two parts
  et_t em5_q;
  logic had_ok5_q;
  sum_t inner_four5_q;
  signed_sum_t rest5_q;
  iso_prod_t iso_prod5_q;

  always_ff @(posedge clk_i) begin
    em5_q         <= em4_q;
    had_ok5_q     <= had_ok4_q;
    inner_four5_q <= inner_four4_q;
    rest5_q       <= $signed({1'b0, rest4_q}) - $signed((SumW + 1)'(eh4_q));
    iso_prod5_q   <= iso_prod_t'(iso_frac_i) * iso_prod_t'(em4_q);
  end

  // isolation energy
  signed_sum_t iso_d;
  et_t em6_q;
  logic had_ok6_q;
  sum_t iso6_q;
  iso_prod_t iso_prod6_q;

  assign iso_d = $signed({1'b0, inner_four5_q}) + rest5_q;

  always_ff @(posedge clk_i) begin
    em6_q       <= em5_q;
    had_ok6_q   <= had_ok5_q;
    iso6_q      <= sum_t'(iso_d);
    iso_prod6_q <= iso_prod5_q;
  end

  // isolation cut and result
  logic pass7_q;
  et_t  em7_q;

  always_ff @(posedge clk_i) begin
    pass7_q <= seed_q[6] & had_ok6_q & ({iso6_q, 6'b0} <= (SumW + 6)'(iso_prod6_q));
    em7_q   <= em6_q;
  end

  assign pass_o = pass7_q;
  assign ring_o = ring_q[7];
  assign col_o  = col_q[7];
  assign et_o   = em7_q;

  `EUL_ASSERT(OneSeedPerBlock, $onehot0(seed_i))
  `EUL_ASSERT(OneWindow, $onehot(win))
  `EUL_ASSERT(IsolationNotNegative, valid_i && seed_q[5] |-> !iso_d[SumW])

endmodule
