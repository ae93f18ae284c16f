`include "eul_assert.svh"

module eul_srt_row
  import eul_pkg::*;
#(
    parameter int unsigned NumIn  = 32,
    parameter int unsigned NumOut = 12,
    parameter int unsigned ItemW  = 24,
    parameter int unsigned KeyW   = 12
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         valid_i,
    input  row_t                         row_i,
    input  tag_t                         tag_i,
    input  logic [ NumIn-1:0][ItemW-1:0] item_i,
    output logic                         valid_o,
    output row_t                         row_o,
    output tag_t                         tag_o,
    output logic [NumOut-1:0][ItemW-1:0] item_o
);

  localparam int unsigned NumPairs = NumIn * (NumIn - 1) / 2;
  localparam int unsigned RankW = $clog2(NumIn);

  typedef logic [ItemW-1:0] item_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [RankW-1:0] rank_t;

  // bit of the pair (i, j) with i < j
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * NumIn - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // pairwise compare
  logic s1_valid_q;
  row_t s1_row_q;
  tag_t s1_tag_q;
  item_t [NumIn-1:0] s1_item_q;
  logic [NumPairs-1:0] s1_above_d;
  logic [NumPairs-1:0] s1_above_q;

  always_comb begin
    s1_above_d = '0;
    for (int unsigned i = 0; i < NumIn; i++) begin
      for (int unsigned j = i + 1; j < NumIn; j++) begin
        s1_above_d[pair_index(i, j)] = key_t'(item_i[j]) > key_t'(item_i[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_row_q   <= row_i;
    s1_tag_q   <= tag_i;
    s1_item_q  <= item_i;
    s1_above_q <= s1_above_d;
  end

  // rank counts the valid items ahead, equal keys in index order
  logic s2_valid_q;
  row_t s2_row_q;
  tag_t s2_tag_q;
  item_t [NumIn-1:0] s2_item_q;
  rank_t [NumIn-1:0] s2_rank_d;
  rank_t [NumIn-1:0] s2_rank_q;

  always_comb begin
    for (int unsigned i = 0; i < NumIn; i++) begin
      s2_rank_d[i] = '0;
      for (int unsigned j = 0; j < NumIn; j++) begin
        if (j < i) begin
          s2_rank_d[i] += rank_t'({s1_item_q[j][ItemW-1] & ~s1_above_q[pair_index(j, i)]});
        end else if (j > i) begin
          s2_rank_d[i] += rank_t'({s1_item_q[j][ItemW-1] & s1_above_q[pair_index(i, j)]});
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_row_q  <= s1_row_q;
    s2_tag_q  <= s1_tag_q;
    s2_item_q <= s1_item_q;
    s2_rank_q <= s2_rank_d;
  end

  // place the leading items by rank
  logic [NumOut-1:0][NumIn-1:0] pick;
  item_t [NumOut-1:0] s3_item_d;
  logic s3_valid_q;
  row_t s3_row_q;
  tag_t s3_tag_q;
  item_t [NumOut-1:0] s3_item_q;

  always_comb begin
    for (int unsigned s = 0; s < NumOut; s++) begin
      s3_item_d[s] = '0;
      for (int unsigned i = 0; i < NumIn; i++) begin
        pick[s][i] = s2_item_q[i][ItemW-1] && (32'(s2_rank_q[i]) == s);
        s3_item_d[s] |= s2_item_q[i] & {ItemW{pick[s][i]}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_row_q  <= s2_row_q;
      s3_tag_q  <= s2_tag_q;
      s3_item_q <= s3_item_d;
    end
  end

  assign valid_o = s3_valid_q;
  assign row_o   = s3_row_q;
  assign tag_o   = s3_tag_q;
  assign item_o  = s3_item_q;

  for (genvar s = 0; s < NumOut; s++) begin : gen_pick_check
    `EUL_ASSERT(PickOneHot, s2_valid_q |-> $onehot0(pick[s]))
  end

endmodule
