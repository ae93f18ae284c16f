`include "eul_assert.svh"

module eul_gdl_word #(
    parameter int unsigned                   Words  = 2,
    // bits of each word that the row stores, the others read 0
    parameter logic        [Words-1:0][31:0] Stored = '1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   req_i,
    input  logic [Words-1:0]       sel_i,
    input  logic                   we_i,
    input  logic [     31:0]       wdata_i,
    input  logic                   row_valid_i,
    input  logic [Words-1:0][31:0] row_i,
    output logic [Words-1:0][31:0] wrow_o,
    output logic                   ack_o,
    output logic [     31:0]       rdata_o
);

  // word select, taken again in every cycle of the held request
  logic [Words-1:0] sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else begin
      sel_q <= sel_i & {Words{req_i}};
    end
  end

  // read merge
  // The write data reaches every word slot unregistered, which is safe because eul_csr holds
  // it from the request until the answer, at least three cycles before the row is written.
  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    for (int w = 0; w < Words; w++) begin
      wrow_o[w] = (sel_q[w] ? wdata_i : row_i[w]) & Stored[w];
      if (sel_q[w]) begin
        rdata |= row_i[w] & Stored[w];
      end
    end
  end

  // answer one cycle after the row arrives
  logic ack_q;
  logic [31:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      rdata_q <= '0;
    end else begin
      ack_q   <= row_valid_i;
      rdata_q <= '0;
      if (row_valid_i && !we_i) begin
        rdata_q <= rdata;
      end
    end
  end

  assign ack_o   = ack_q;
  assign rdata_o = rdata_q;

  `EUL_ASSERT(OneWord, $onehot0(sel_q))
  `EUL_ASSERT(RowWithRequest, row_valid_i |-> req_i && sel_q == sel_i)

endmodule
