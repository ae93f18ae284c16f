`include "eul_assert.svh"

module eul_srt_final
  import eul_pkg::*;
#(
    parameter int unsigned NumOut   = 12,
    parameter int unsigned NumLists = 3,
    parameter int unsigned ItemW    = 24,
    parameter int unsigned KeyW     = 12
) (
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                       start_i,
    input  tag_t                                       tag_i,
    input  row_t [NumLists-1:0][NumOut-1:0]            list_row_i,
    input  logic [NumLists-1:0][NumOut-1:0][ItemW-1:0] list_item_i,
    input  logic                                       load_i,
    output logic                                       valid_o,
    output tag_t                                       tag_o,
    output logic [  NumOut-1:0][ ItemW-1:0]            item_o
);

  localparam int unsigned NumPairs = NumLists * (NumLists - 1) / 2;
  localparam int unsigned OrderW = KeyW + RowW;
  localparam int unsigned CountW = $clog2((NumLists - 1) * NumOut + 1);

  typedef logic [ItemW-1:0] item_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [OrderW-1:0] order_t;
  typedef logic [CountW-1:0] count_t;

  // pair of lists (a, b) with a < b
  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    return a * NumLists - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  // larger key first, then the earlier row
  function automatic order_t order(key_t key, row_t row);
    return {key, ~row};
  endfunction

  // compare every pair of entries from different lists
  // The lists are copied because the next crossing overwrites them before the output is placed.
  logic f1_done_q;
  tag_t f1_tag_q;
  item_t [NumLists-1:0][NumOut-1:0] f1_item_q;
  logic [NumPairs-1:0][NumOut-1:0][NumOut-1:0] f1_above_d;
  logic [NumPairs-1:0][NumOut-1:0][NumOut-1:0] f1_above_q;

  // bit [i][j] of pair (a, b) is set when entry j of list b is ahead of entry i of list a
  always_comb begin
    for (int unsigned a = 0; a < NumLists; a++) begin
      for (int unsigned b = a + 1; b < NumLists; b++) begin
        for (int unsigned i = 0; i < NumOut; i++) begin
          for (int unsigned j = 0; j < NumOut; j++) begin
            f1_above_d[pair_index(a, b)][i][j] = order(key_t'(list_item_i[b][j]), list_row_i[b][j])
                > order(key_t'(list_item_i[a][i]), list_row_i[a][i]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_done_q <= 1'b0;
    end else begin
      f1_done_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      f1_tag_q   <= tag_i;
      f1_item_q  <= list_item_i;
      f1_above_q <= f1_above_d;
    end
  end

  // entries ahead in the other lists
  count_t [NumLists-1:0][NumOut-1:0] f2_ahead_d;
  count_t [NumLists-1:0][NumOut-1:0] f2_ahead_q;
  logic f2_ready_q;

  always_comb begin
    for (int unsigned a = 0; a < NumLists; a++) begin
      for (int unsigned i = 0; i < NumOut; i++) begin
        f2_ahead_d[a][i] = '0;
        for (int unsigned b = 0; b < NumLists; b++) begin
          for (int unsigned j = 0; j < NumOut; j++) begin
            if (b > a) begin
              f2_ahead_d[a][i] += count_t'({
                f1_item_q[b][j][ItemW-1] & f1_above_q[pair_index(a, b)][i][j]
              });
            end else if (b < a) begin
              f2_ahead_d[a][i] += count_t'({
                f1_item_q[b][j][ItemW-1] & ~f1_above_q[pair_index(b, a)][j][i]
              });
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_done_q) begin
      f2_ahead_q <= f2_ahead_d;
    end
  end

  // a result is ready from its count until it is loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_ready_q <= 1'b0;
    end else if (f1_done_q) begin
      f2_ready_q <= 1'b1;
    end else if (load_i) begin
      f2_ready_q <= 1'b0;
    end
  end

  // place by position into the output register
  logic [NumOut-1:0][NumLists-1:0][NumOut-1:0] pick;
  item_t [NumOut-1:0] out_item_d;
  logic out_valid_q;
  tag_t out_tag_q;
  item_t [NumOut-1:0] out_item_q;

  always_comb begin
    for (int unsigned s = 0; s < NumOut; s++) begin
      out_item_d[s] = '0;
      for (int unsigned a = 0; a < NumLists; a++) begin
        for (int unsigned i = 0; i < NumOut; i++) begin
          pick[s][a][i] = f1_item_q[a][i][ItemW-1] && (i <= s) && (32'(f2_ahead_q[a][i]) == s - i);
          out_item_d[s] |= f1_item_q[a][i] & {ItemW{pick[s][a][i]}};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_tag_q   <= '0;
      out_item_q  <= '0;
    end else begin
      out_valid_q <= load_i;
      if (load_i) begin
        out_tag_q  <= f1_tag_q;
        out_item_q <= out_item_d;
      end
    end
  end

  assign valid_o = out_valid_q;
  assign tag_o   = out_tag_q;
  assign item_o  = out_item_q;

  `EUL_ASSERT(LoadAfterCount, load_i |-> f2_ready_q)

  for (genvar s = 0; s < NumOut; s++) begin : gen_pick_check
    `EUL_ASSERT(PickOneHot, load_i |-> $onehot0(pick[s]))
  end

endmodule
