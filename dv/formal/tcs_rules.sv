`include "eul_assert.svh"

module tcs_rules
  import eul_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            strobe_i,
    input logic            orbit_i,
    input logic            resync_i,
    input logic            daq_busy_i,
    input logic            derand_busy_i,
    input logic            lnk_ready_i,
    input logic            tables_ready_i,
    input logic            swap_req_i,
    input logic            cnt_clear_i,
    input algo_res_t       algo_i,
    input tcs_cfg_t  [1:0] cfg_i
);

  // small windows and counts, one rule set per bank, fixed for the run
  localparam int unsigned MaxWindow = 4;
  localparam int unsigned CountW = 10;
  localparam int unsigned HistoryMax = 511;

  tcs_cfg_t [1:0] cfg;

  // reset in the first cycle, where the rules are picked and then held
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
      cfg <= cfg_i;
    end
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < NumRules; r++) begin
        assume (32'(cfg[b].rule[r].window) <= MaxWindow);
      end
    end
  end

  xing_t xing;
  decision_t decision;
  logic l1a_valid;
  logic l1a_accept;
  xnum_t l1a_xnum;
  logic [NumAlgos-1:0] l1a_algo;
  tcs_status_t status;

  eul_tcs u_tcs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strobe_i      (strobe_i),
      .orbit_i       (orbit_i),
      .resync_i      (resync_i),
      .daq_busy_i    (daq_busy_i),
      .derand_busy_i (derand_busy_i),
      .lnk_ready_i   (lnk_ready_i),
      .tables_ready_i(tables_ready_i),
      .swap_req_i    (swap_req_i),
      .cnt_clear_i   (cnt_clear_i),
      .cfg_i         (cfg),
      .algo_i        (algo_i),
      .xing_o        (xing),
      .decision_o    (decision),
      .l1a_valid_o   (l1a_valid),
      .l1a_accept_o  (l1a_accept),
      .l1a_xnum_o    (l1a_xnum),
      .l1a_algo_o    (l1a_algo),
      .status_o      (status),
      .rate_req_i    (1'b0),
      .rate_word_i   ('0),
      .rate_rsp_o    (),
      .rate_ready_o  ()
  );

  // accepts of the latest decided crossings, bit j for the crossing j + 1 back
  logic [MaxWindow-1:0] accept_hist_q;
  logic [CountW-1:0] accepts_q;
  logic [CountW-1:0] decided_q;
  logic [CountW-2:0] pushes_q;
  logic [MaxWindow-1:0][CountW-1:0] total_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_hist_q <= '0;
      accepts_q <= '0;
      decided_q <= '0;
      pushes_q <= '0;
      total_hist_q <= '0;
    end else if (l1a_valid) begin
      accept_hist_q <= {accept_hist_q[MaxWindow-2:0], l1a_accept};
      accepts_q <= accepts_q + CountW'(l1a_accept);
      pushes_q <= pushes_q + 1'b1;
      total_hist_q <= {total_hist_q[MaxWindow-2:0], accepts_q + CountW'(l1a_accept)};
      if (decided_q != '1) begin
        decided_q <= decided_q + 1'b1;
      end
    end
  end

  function automatic int unsigned recent(logic [8:0] window);
    recent = 0;
    for (int j = 0; j + 1 < MaxWindow; j++) begin
      if (32'(j) + 1 < 32'(window)) begin
        recent += 32'(accept_hist_q[j]);
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // an accept never makes k accepts in any w crossings of its bank's rules
      if (l1a_valid && l1a_accept) begin
        for (int r = 0; r < NumRules; r++) begin
          if (cfg[decision.tag.bank].rule[r].window != '0) begin
            assert (recent(cfg[decision.tag.bank].rule[r].window) <
                    32'(cfg[decision.tag.bank].rule[r].count));
          end
        end
      end

      // crossings are counted only once the first strobe has started them
      assert (u_tcs.started_q || (u_tcs.xings_q == '0 && u_tcs.phase_q == '0));
      assert (u_tcs.phase_q < 4'(CyclesPerXing));
      assert (32'(u_tcs.xings_q) <= (L1aLatency - 1) / CyclesPerXing + 1);
      for (int step = 0; step < NumRules + 4; step++) begin
        if (u_tcs.u_rules.step_q[step]) begin
          assert (u_tcs.started_q && 32'(u_tcs.phase_q) == (L1aLatency - 9 + step) % CyclesPerXing);
        end
      end

      // the running totals of the unit against the accepts seen at the output
      assert (u_tcs.u_rules.total_q == accepts_q);
      assert (32'(u_tcs.u_rules.decided_q) == ((decided_q < 10'd511) ? 32'(decided_q) : 511));
      assert (decided_q >= 10'(MaxWindow) || (accept_hist_q >> decided_q) == '0);
      assert (decided_q >= 10'(MaxWindow) || accepts_q == CountW'($countones(accept_hist_q)));
      assert (u_tcs.u_rules.slot_q == pushes_q);
      assert (decided_q > 10'(HistoryMax) || 10'(pushes_q) == decided_q);
      if (32'(u_tcs.xings_q) <= (L1aLatency - 1) / CyclesPerXing) begin
        assert (decided_q == '0 && accepts_q == '0 && !l1a_valid);
      end
      assert (decided_q == '0 || total_hist_q[0] == accepts_q);
      for (int j = 0; j + 1 < MaxWindow; j++) begin
        if (decided_q > 10'(j + 1)) begin
          assert (total_hist_q[j] - total_hist_q[j+1] == CountW'(accept_hist_q[j]));
        end
      end
      for (int j = 0; j < MaxWindow; j++) begin
        if (decided_q > 10'(j)) begin
          assert (u_tcs.u_rules.u_history.g_model.mem_q[pushes_q-9'(j+1)] == total_hist_q[j]);
        end
      end
    end
  end

endmodule
