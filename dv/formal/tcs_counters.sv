`include "eul_assert.svh"

module tcs_counters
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
    input tcs_cfg_t  [1:0] cfg_i,
    input algo_res_t       algo_i
);

  logic init_q = 1'b1;

  xing_t xing;
  decision_t decision;
  logic l1a_valid;
  logic l1a_accept;
  xnum_t l1a_xnum;
  logic [NumAlgos-1:0] l1a_algo;
  tcs_status_t status;

  // the algorithm result comes on its schedule with the tag of the crossing
  // being decided, as eul_gdl delivers it
  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
    if (algo_i.valid) begin
      assume (u_tcs.algo_due && algo_i.tag == u_tcs.info_tag_q);
    end
  end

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
      .cfg_i         (cfg_i),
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

  // crossings that want an accept, and the counts seen one cycle back
  logic want_q;
  logic dead_q;
  logic accept_q;
  logic clear_q;
  logic [31:0] event_cnt_q;
  logic [31:0] dead_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= 1'b0;
      dead_q <= 1'b0;
      accept_q <= 1'b0;
      clear_q <= 1'b0;
      event_cnt_q <= '0;
      dead_cnt_q <= '0;
    end else begin
      if (algo_i.valid) begin
        want_q <= algo_i.final_or && algo_i.tag.trig_en;
      end else if (l1a_valid) begin
        want_q <= 1'b0;
      end
      dead_q <= l1a_valid && want_q && !l1a_accept;
      accept_q <= l1a_accept;
      clear_q <= cnt_clear_i;
      event_cnt_q <= status.event_cnt;
      dead_cnt_q <= status.dead_cnt;
    end
  end

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // accepts only for crossings that want one, numbered by EVENT_CNT before them
      if (l1a_accept) begin
        assert (want_q);
        assert (decision.valid && decision.accept);
        if (!clear_q) begin
          assert (decision.event_num == status.event_cnt);
        end
      end

      // EVENT_CNT and DEAD_CNT count modulo 2^32, and a clear meeting an
      // increment may keep it or not
      if (clear_q) begin
        assert (status.event_cnt <= 32'(accept_q));
        assert (status.dead_cnt <= 32'(dead_q));
      end else begin
        assert (status.event_cnt == event_cnt_q + 32'(accept_q));
        assert (status.dead_cnt == dead_cnt_q + 32'(dead_q));
      end

      // unit state behind the counts
      assert (u_tcs.started_q || (u_tcs.xings_q == '0 && u_tcs.phase_q == '0));
      assert (u_tcs.phase_q < 4'(CyclesPerXing));
      assert (32'(u_tcs.xings_q) <= (L1aLatency - 1) / CyclesPerXing + 1);
      assert (!u_tcs.algo_have_q || (u_tcs.started_q &&
              (32'(u_tcs.xings_q) == (L1aLatency - 1) / CyclesPerXing + 1 ||
               u_tcs.phase_q == 4'(CyclesPerXing - 1) || u_tcs.phase_q == '0)));
      assert (l1a_valid || want_q == u_tcs.wanted);
      assert (u_tcs.dead_q == (l1a_valid && want_q && !l1a_accept));
    end
  end

endmodule
