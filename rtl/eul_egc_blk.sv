`include "eul_assert.svh"

module eul_egc_blk
  import eul_pkg::*;
(
    input  logic                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // stage 1: seeds of rings 2k, 2k+1 by columns 2j, 2j+1
    input  logic [      1:0][1:0]               seed_i,
    // stage 1: ring pairs (2k-1, 2k), (2k, 2k+1), (2k+1, 2k+2) of columns 2j-1 to 2j+2
    input  logic [      2:0][3:0][  TowerEtW:0] em_pair_i,
    input  logic [      2:0][3:0][  TowerEtW:0] had_pair_i,
    // stage 3
    input  logic [      7:0]                    had_frac_i,
    // stage 4: 5-ring sums centred on rings 2k, 2k+1 of columns 2j-2 to 2j+3
    input  logic [      1:0][5:0][TowerEtW+3:0] ring5_i,
    // stage 5
    input  logic [      7:0]                    iso_frac_i,
    // stage 7 result
    output logic                                pass_o,
    output logic                                ring_o,
    output logic                                col_o,
    output logic [EgEtW-1:0]                    et_o
);

  localparam int unsigned PairW = TowerEtW + 1;
  localparam int unsigned Ring5W = TowerEtW + 4;
  localparam int unsigned EhW = EgEtW + 1;
  localparam int unsigned ProdW = EgEtW + 8;
  localparam int unsigned HalfW = Ring5W + 1;
  localparam int unsigned SumW = Ring5W + 2;

  typedef logic [PairW-1:0] pair_t;
  typedef logic [EgEtW-1:0] et_t;
  typedef logic [EhW-1:0] eh_t;
  typedef logic [ProdW-1:0] prod_t;
  typedef logic [Ring5W-1:0] ring5_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic signed [HalfW-1:0] rest_t;

  // seed position in the block
  logic seed;
  logic ring;
  logic col;

  assign seed = |seed_i;
  assign ring = seed_i[1][0] | seed_i[1][1];
  assign col  = seed_i[0][1] | seed_i[1][1];

  // the four windows: Q0, Q1 on ring pair ring + 1, Q2, Q3 on ring pair ring
  pair_t [1:0][2:0] em_sel;
  pair_t [1:0][2:0] had_sel;
  et_t [3:0] em_quad_d;
  et_t [3:0] had_quad_d;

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

  logic [6:1] seed_q;
  logic [7:1] ring_q;
  logic [7:1] col_q;
  et_t  [3:0] em_quad_q;
  et_t  [3:0] had_quad_q;

  always_ff @(posedge clk_i) begin
    seed_q     <= {seed_q[5:1], seed};
    ring_q     <= {ring_q[6:1], ring};
    col_q      <= {col_q[6:1], col};
    em_quad_q  <= em_quad_d;
    had_quad_q <= had_quad_d;
  end

  // cluster: the first window with the largest EM sum
  logic [2:0][3:0] ge;
  logic [3:0] win;
  et_t em_d;
  et_t had_d;
  et_t em2_q;
  et_t had2_q;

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
    em2_q  <= em_d;
    had2_q <= had_d;
  end

  // cluster EM plus HAD, hadronic product
  et_t   em3_q;
  et_t   had3_q;
  eh_t   eh3_q;
  prod_t had_prod3_q;

  always_ff @(posedge clk_i) begin
    em3_q       <= em2_q;
    had3_q      <= had2_q;
    eh3_q       <= eh_t'(em2_q) + eh_t'(had2_q);
    had_prod3_q <= prod_t'(had_frac_i) * prod_t'(em2_q);
  end

  // hadronic cut, 5x5 columns of the seed ring in two pairs and a single
  ring5_t [5:0] ring5;
  half_t [1:0] half_d;
  et_t em4_q;
  eh_t eh4_q;
  logic had_ok4_q;
  half_t [1:0] half4_q;
  ring5_t last4_q;

  assign ring5 = ring5_i[ring_q[3]];

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      half_d[h] = half_t'(ring5[2*h+col_q[3]]) + half_t'(ring5[2*h+1+col_q[3]]);
    end
  end

  always_ff @(posedge clk_i) begin
    em4_q     <= em3_q;
    eh4_q     <= eh3_q;
    had_ok4_q <= prod_t'({had3_q, 6'b0}) <= had_prod3_q;
    half4_q   <= half_d;
    last4_q   <= ring5[4+col_q[3]];
  end

  // 5x5 sum without its last column, last column less the cluster
  et_t   em5_q;
  logic  had_ok5_q;
  sum_t  part5_q;
  rest_t rest5_q;
  prod_t iso_prod5_q;

  always_ff @(posedge clk_i) begin
    em5_q       <= em4_q;
    had_ok5_q   <= had_ok4_q;
    part5_q     <= sum_t'(half4_q[0]) + sum_t'(half4_q[1]);
    rest5_q     <= rest_t'(last4_q) - rest_t'(eh4_q);
    iso_prod5_q <= prod_t'(iso_frac_i) * prod_t'(em4_q);
  end

  // isolation energy
  logic signed [SumW:0] iso_d;
  et_t em6_q;
  logic had_ok6_q;
  sum_t iso6_q;
  prod_t iso_prod6_q;

  assign iso_d = $signed({1'b0, part5_q}) + (SumW + 1)'(rest5_q);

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
  `EUL_ASSERT(IsolationNotNegative, seed_q[5] |-> !iso_d[SumW])

endmodule
