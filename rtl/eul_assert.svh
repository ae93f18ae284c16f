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
`else
`define EUL_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define EUL_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define EUL_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`endif

`endif
