`ifndef EUL_ASSERT_SVH
`define EUL_ASSERT_SVH

// concurrent assertions, compiled out for synthesis
`ifndef SYNTHESIS
`define EUL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define EUL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define EUL_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// saturating count of cycles since reset, so that a $past never reaches into the reset
`define EUL_SINCE_RESET(name, width, clk = clk_i, rst_n = rst_ni) \
  logic [width-1:0] name; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!rst_n) begin \
      name <= '0; \
    end else if (!(&name)) begin \
      name <= name + 1'b1; \
    end \
  end
`else
`define EUL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define EUL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define EUL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define EUL_SINCE_RESET(name, width, clk = clk_i, rst_n = rst_ni)
`endif

// rows 0 to rows-1 of a crossing on consecutive cycles with one tag, then a gap or row 0
`define EUL_ASSERT_ROWS(name, valid, row, tag, rows = NumRows, clk = clk_i, rst_n = rst_ni) \
  `EUL_ASSERT(name``InRange, (valid) |-> 32'(row) < (rows), clk, rst_n) \
  `EUL_ASSERT(name``InStart, $rose(valid) |-> (row) == '0, clk, rst_n) \
  `EUL_ASSERT(name``InStep, (valid) && 32'(row) != (rows) - 1 \
      |=> (valid) && (row) == $past(row) + 1'b1 && (tag) == $past(tag), clk, rst_n) \
  `EUL_ASSERT(name``InWrap, (valid) && 32'(row) == (rows) - 1 |=> !(valid) || (row) == '0, \
      clk, rst_n)

// a header that leaves latency cycles after it arrived, once the since-reset count allows
`define EUL_ASSERT_LANDS(name, out_hdr, in_hdr, latency, since_reset = since_reset_q) \
  `EUL_ASSERT(name, 32'(since_reset) >= 32'(latency) |-> (out_hdr) == $past(in_hdr, latency))

`endif
