`include "eul_assert.svh"

module eul_srt_merge
  import eul_pkg::*;
#(
    parameter int unsigned NumOut    = 12,
    parameter int unsigned NumInRows = 10,
    parameter int unsigned NumLists  = 3,
    parameter int unsigned ItemW     = 24,
    parameter int unsigned KeyW      = 12
) (
    input  logic                                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                       valid_i,
    input  row_t                                       row_i,
    input  tag_t                                       tag_i,
    input  logic [  NumOut-1:0][ ItemW-1:0]            item_i,
    output logic                                       done_o,
    output tag_t                                       tag_o,
    output row_t [NumLists-1:0][NumOut-1:0]            list_row_o,
    output logic [NumLists-1:0][NumOut-1:0][ItemW-1:0] list_item_o
);

  localparam int unsigned ListW = (NumLists > 1) ? $clog2(NumLists) : 1;
  localparam int unsigned CountW = $clog2(NumOut + 1);

  typedef logic [ItemW-1:0] item_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [ListW-1:0] list_t;
  typedef logic [CountW-1:0] count_t;

  // running lists, one per row residue
  row_t [NumLists-1:0][NumOut-1:0] list_row_q;
  item_t [NumLists-1:0][NumOut-1:0] list_item_q;

  // list of the incoming row and whether it starts that list
  list_t in_list;
  logic in_fresh;

  assign in_list  = list_t'(32'(row_i) % NumLists);
  assign in_fresh = 32'(row_i) < NumLists;

  // compare the new row against its list
  logic m1_valid_q;
  row_t m1_row_q;
  tag_t m1_tag_q;
  list_t m1_list_q;
  logic m1_fresh_q;
  item_t [NumOut-1:0] m1_item_q;
  logic [NumOut-1:0][NumOut-1:0] m1_above_d;
  logic [NumOut-1:0][NumOut-1:0] m1_above_q;

  // bit [a][b] is set when new entry b has a larger key than list entry a
  always_comb begin
    for (int unsigned a = 0; a < NumOut; a++) begin
      for (int unsigned b = 0; b < NumOut; b++) begin
        m1_above_d[a][b] = key_t'(item_i[b]) > key_t'(list_item_q[in_list][a]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    m1_row_q   <= row_i;
    m1_tag_q   <= tag_i;
    m1_list_q  <= in_list;
    m1_fresh_q <= in_fresh;
    m1_item_q  <= item_i;
    m1_above_q <= m1_above_d;
  end

  // count the entries ahead in the other list
  logic [NumOut-1:0] m1_list_valid;
  count_t [NumOut-1:0] m2_ahead_list_d;
  count_t [NumOut-1:0] m2_ahead_new_d;
  logic m2_valid_q;
  row_t m2_row_q;
  tag_t m2_tag_q;
  list_t m2_list_q;
  logic m2_fresh_q;
  item_t [NumOut-1:0] m2_item_q;
  count_t [NumOut-1:0] m2_ahead_list_q;
  count_t [NumOut-1:0] m2_ahead_new_q;

  always_comb begin
    for (int unsigned a = 0; a < NumOut; a++) begin
      m1_list_valid[a] = list_item_q[m1_list_q][a][ItemW-1] & ~m1_fresh_q;
    end
    for (int unsigned a = 0; a < NumOut; a++) begin
      m2_ahead_list_d[a] = '0;
      for (int unsigned b = 0; b < NumOut; b++) begin
        m2_ahead_list_d[a] += count_t'({m1_item_q[b][ItemW-1] & m1_above_q[a][b]});
      end
    end
    for (int unsigned b = 0; b < NumOut; b++) begin
      m2_ahead_new_d[b] = '0;
      for (int unsigned a = 0; a < NumOut; a++) begin
        m2_ahead_new_d[b] += count_t'({m1_list_valid[a] & ~m1_above_q[a][b]});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid_q <= 1'b0;
    end else begin
      m2_valid_q <= m1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m2_row_q        <= m1_row_q;
    m2_tag_q        <= m1_tag_q;
    m2_list_q       <= m1_list_q;
    m2_fresh_q      <= m1_fresh_q;
    m2_item_q       <= m1_item_q;
    m2_ahead_list_q <= m2_ahead_list_d;
    m2_ahead_new_q  <= m2_ahead_new_d;
  end

  // place both lists by position and write the running list back
  // The list is read here again rather than piped. Rows of one list are three apart, so nothing
  // writes it between the compare and this write.
  logic [NumOut-1:0] m2_list_valid;
  logic [NumOut-1:0][NumOut-1:0] pick_list;
  logic [NumOut-1:0][NumOut-1:0] pick_new;
  row_t [NumOut-1:0] merged_row;
  item_t [NumOut-1:0] merged_item;

  always_comb begin
    for (int unsigned a = 0; a < NumOut; a++) begin
      m2_list_valid[a] = list_item_q[m2_list_q][a][ItemW-1] & ~m2_fresh_q;
    end
    for (int unsigned s = 0; s < NumOut; s++) begin
      merged_row[s]  = '0;
      merged_item[s] = '0;
      for (int unsigned a = 0; a < NumOut; a++) begin
        pick_list[s][a] = m2_list_valid[a] && (a <= s) && (32'(m2_ahead_list_q[a]) == s - a);
        merged_row[s] |= list_row_q[m2_list_q][a] & {RowW{pick_list[s][a]}};
        merged_item[s] |= list_item_q[m2_list_q][a] & {ItemW{pick_list[s][a]}};
      end
      for (int unsigned b = 0; b < NumOut; b++) begin
        pick_new[s][b] = m2_item_q[b][ItemW-1] && (b <= s) && (32'(m2_ahead_new_q[b]) == s - b);
        merged_row[s] |= m2_row_q & {RowW{pick_new[s][b]}};
        merged_item[s] |= m2_item_q[b] & {ItemW{pick_new[s][b]}};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_row_q  <= '0;
      list_item_q <= '0;
    end else if (m2_valid_q) begin
      list_row_q[m2_list_q]  <= merged_row;
      list_item_q[m2_list_q] <= merged_item;
    end
  end

  // every list is complete once the last row is written
  logic done_q;
  tag_t done_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= m2_valid_q && (32'(m2_row_q) == NumInRows - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (m2_valid_q) begin
      done_tag_q <= m2_tag_q;
    end
  end

  assign done_o      = done_q;
  assign tag_o       = done_tag_q;
  assign list_row_o  = list_row_q;
  assign list_item_o = list_item_q;

  `EUL_ASSERT(RowInRange, valid_i |-> 32'(row_i) < NumInRows)

  for (genvar s = 0; s < NumOut; s++) begin : gen_pick_check
    `EUL_ASSERT(PickOneHot, m2_valid_q |-> $onehot0({pick_list[s], pick_new[s]}))
  end

endmodule
