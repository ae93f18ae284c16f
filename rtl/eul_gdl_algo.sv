`include "eul_assert.svh"

module eul_gdl_algo
  import eul_pkg::*;
  import eul_gdl_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      cfg_load_i,
    // verilator lint_off UNUSEDSIGNAL
    // reserved bits of the table words
    input  algo_word_t                cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      select_i,
    input  logic       [NumConds-1:0] cond_i,
    input  logic                      lookup_i,
    input  logic                      trig_en_i,
    input  logic                      scale_i,
    input  logic                      ps_clear_i,
    output logic                      pre_o,
    output logic                      pass_o
);

  localparam int unsigned AccW = PrescaleW;
  localparam logic [AccW:0] Step = (AccW + 1)'(256);

  // configuration of the crossing, the step is max(P, 256) - 256
  logic [CondIdxW-1:0] c0_q;
  logic [CondIdxW-1:0] c1_q;
  logic [CondIdxW-1:0] c2_q;
  logic [CondIdxW-1:0] c3_q;
  logic [CondIdxW-1:0] veto_q;
  logic [TruthW-1:0] truth_q;
  logic [AccW-1:0] excess_q;
  logic never_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_q <= '0;
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      veto_q <= '0;
      truth_q <= '0;
      excess_q <= '0;
      never_q <= 1'b1;
    end else if (cfg_load_i) begin
      c0_q <= cfg_i.c0;
      c1_q <= cfg_i.c1;
      c2_q <= cfg_i.c2;
      c3_q <= cfg_i.c3;
      veto_q <= cfg_i.veto;
      truth_q <= cfg_i.truth;
      excess_q <= (cfg_i.prescale[AccW-1:8] == '0) ? '0 : cfg_i.prescale - AccW'(256);
      never_q <= (cfg_i.prescale == '0);
    end
  end

  // condition bits
  logic [4:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (select_i) begin
      index_q <= {cond_i[veto_q], cond_i[c3_q], cond_i[c2_q], cond_i[c1_q], cond_i[c0_q]};
    end
  end

  // preliminary accept
  logic pre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q <= 1'b0;
    end else if (lookup_i) begin
      pre_q <= truth_q[index_q] & trig_en_i;
    end
  end

  // fractional prescaler, acc + 256 >= P is the same test as acc >= P - 256
  logic [AccW-1:0] acc_q;
  logic [AccW:0] acc_less;
  logic [AccW:0] acc_more;
  logic hit;
  logic pass_q;

  assign acc_less = {1'b0, acc_q} - {1'b0, excess_q};
  assign acc_more = {1'b0, acc_q} + Step;
  assign hit = !never_q && !acc_less[AccW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      pass_q <= 1'b0;
    end else begin
      if (scale_i) begin
        pass_q <= pre_q & hit;
      end
      if (ps_clear_i) begin
        acc_q <= '0;
      end else if (scale_i && pre_q && !never_q) begin
        acc_q <= hit ? acc_less[AccW-1:0] : acc_more[AccW-1:0];
      end
    end
  end

  assign pre_o  = pre_q;
  assign pass_o = pass_q;

  // the accumulator stays below 2^24 because it only grows while under P
  `EUL_ASSERT(AccBound, scale_i && pre_q && !never_q && !hit |-> !acc_more[AccW])

endmodule
