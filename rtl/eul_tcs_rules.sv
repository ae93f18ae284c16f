`include "eul_assert.svh"

module eul_tcs_rules
  import eul_pkg::*;
(
    input  logic           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           prepare_i,
    input  logic           push_i,
    input  logic           accept_i,
    input  logic           bank_i,
    input  tcs_cfg_t [1:0] cfg_i,
    output logic           veto_o
);

  localparam int unsigned WindowW = $bits(cfg_i[0].rule[0].window);
  localparam int unsigned HistoryDepth = 2 ** WindowW;
  localparam int unsigned SlotW = WindowW;
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned NumSteps = NumRules + 4;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [CountW-1:0] count_t;

  // step s of the check is sampled at the (s + 1)th edge after prepare_i
  logic [NumSteps-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[NumSteps-2:0], prepare_i};
    end
  end

  // cumulative accepts per decided crossing
  slot_t  slot_q;
  count_t total_q;
  count_t decided_q;
  count_t total_next;

  assign total_next = total_q + count_t'(accept_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q    <= '0;
      total_q   <= '0;
      decided_q <= '0;
    end else if (push_i) begin
      slot_q  <= slot_q + slot_t'(1);
      total_q <= total_next;
      if (decided_q != count_t'(HistoryDepth - 1)) begin
        decided_q <= decided_q + count_t'(1);
      end
    end
  end

  // rules of the crossing's bank
  logic [NumRules-1:0][WindowW-1:0] window_q;
  logic [NumRules-1:0][7:0] limit_q;
  logic [NumRules-1:0] off_q;
  logic [NumRules-1:0] before_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q       <= '0;
      limit_q        <= '0;
      off_q          <= '1;
      before_reset_q <= '0;
    end else if (step_q[0]) begin
      for (int r = 0; r < NumRules; r++) begin
        window_q[r] <= cfg_i[bank_i].rule[r].window;
        limit_q[r] <= cfg_i[bank_i].rule[r].count;
        off_q[r] <= cfg_i[bank_i].rule[r].window == '0;
        before_reset_q[r] <= count_t'(cfg_i[bank_i].rule[r].window) > decided_q;
      end
    end
  end

  // total at crossing n - w, one read per rule
  logic   history_re;
  slot_t  history_raddr;
  count_t history_rdata;

  always_comb begin
    history_re    = 1'b0;
    history_raddr = '0;
    for (int r = 0; r < NumRules; r++) begin
      if (step_q[1+r]) begin
        history_re    = 1'b1;
        history_raddr = slot_q - window_q[r];
      end
    end
  end

  eul_ram_1r1w #(
      .Depth(HistoryDepth),
      .Width(CountW)
  ) u_history (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i),
      .waddr_i(slot_q),
      .wdata_i(total_next),
      .re_i   (history_re),
      .raddr_i(history_raddr),
      .rdata_o(history_rdata)
  );

  // accepts in crossings n - w + 1 to n - 1
  count_t [NumRules-1:0] recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_q <= '0;
    end else begin
      for (int r = 0; r < NumRules; r++) begin
        if (step_q[2+r]) begin
          if (before_reset_q[r]) begin
            recent_q[r] <= total_q;
          end else begin
            recent_q[r] <= total_q - history_rdata;
          end
        end
      end
    end
  end

  // limit check
  logic [NumRules-1:0] broken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      broken_q <= '0;
    end else begin
      for (int r = 0; r < NumRules; r++) begin
        if (step_q[3+r]) begin
          broken_q[r] <= !off_q[r] && (recent_q[r] >= count_t'(limit_q[r]));
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      veto_o <= 1'b0;
    end else if (step_q[NumSteps-1]) begin
      veto_o <= |broken_q;
    end
  end

`ifndef SYNTHESIS
  // accepts of the latest decided crossings, bit j for the crossing j + 1 back
  logic [HistoryDepth-1:0] accept_hist_q;
  logic prepared_q;
  tcs_cfg_t check_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_hist_q <= '0;
      prepared_q <= 1'b0;
      check_cfg_q <= '0;
    end else begin
      prepared_q <= prepare_i;
      if (push_i) begin
        accept_hist_q <= {accept_hist_q[HistoryDepth-2:0], accept_i};
      end
      if (prepared_q) begin
        check_cfg_q <= cfg_i[bank_i];
      end
    end
  end

  function automatic logic [HistoryDepth-1:0] window_mask(logic [WindowW-1:0] window);
    window_mask = (HistoryDepth'(1) << (32'(window) - 1)) - 1'b1;
  endfunction
`endif

  // an accept never makes k accepts in any w crossings
  for (genvar r = 0; r < NumRules; r++) begin : gen_rule_check
    `EUL_ASSERT(RuleKept,
                push_i && accept_i && check_cfg_q.rule[r].window != '0 |-> $countones(
                    accept_hist_q & window_mask(check_cfg_q.rule[r].window)
                ) < 32'(check_cfg_q.rule[r].count))
  end

  `EUL_ASSERT(NoPushDuringCheck, push_i |-> ~|step_q[NumSteps-2:0])
  `EUL_ASSERT(PrepareSpacing, prepare_i |=> !prepare_i [* NumSteps])

endmodule
