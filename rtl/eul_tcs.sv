`include "eul_assert.svh"

module eul_tcs
  import eul_pkg::*;
#(
    localparam int unsigned RateW = $clog2(2 * NumAlgos)
) (
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       strobe_i,
    input  logic                       orbit_i,
    input  logic                       resync_i,
    input  logic                       daq_busy_i,
    input  logic                       derand_busy_i,
    input  logic                       lnk_ready_i,
    input  logic                       tables_ready_i,
    input  logic                       swap_req_i,
    input  logic                       cnt_clear_i,
    input  logic                       rate_req_i,
    input  logic        [   RateW-1:0] rate_word_i,
    output tbl_rsp_t                   rate_rsp_o,
    output logic                       rate_ready_o,
    input  tcs_cfg_t    [         1:0] cfg_i,
    input  algo_res_t                  algo_i,
    output xing_t                      xing_o,
    output decision_t                  decision_o,
    output logic                       l1a_valid_o,
    output logic                       l1a_accept_o,
    output xnum_t                      l1a_xnum_o,
    output logic        [NumAlgos-1:0] l1a_algo_o,
    output tcs_status_t                status_o
);

  localparam int unsigned PhaseW = $clog2(CyclesPerXing);
  localparam int unsigned InFlight = (L1aLatency + CyclesPerXing - 1) / CyclesPerXing;
  localparam int unsigned RingDepth = 16;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned CountW = $clog2(InFlight + 1);

  // the decision of crossing n is registered at edge t_n + L - 1, and the
  // rule check for it starts nine edges earlier
  localparam int unsigned DecideCycle = L1aLatency - 1;
  localparam int unsigned PrepareCycle = DecideCycle - 9;
  localparam int unsigned AlgoCycle = TAlgo;
  localparam logic [PhaseW-1:0] DecidePhase = PhaseW'(DecideCycle % CyclesPerXing);
  localparam logic [PhaseW-1:0] PreparePhase = PhaseW'(PrepareCycle % CyclesPerXing);
  localparam logic [PhaseW-1:0] AlgoPhase = PhaseW'(AlgoCycle % CyclesPerXing);
  localparam logic [CountW-1:0] DecideXings = CountW'(DecideCycle / CyclesPerXing + 1);
  localparam logic [CountW-1:0] PrepareXings = CountW'(PrepareCycle / CyclesPerXing + 1);
  localparam logic [CountW-1:0] AlgoXings = CountW'(AlgoCycle / CyclesPerXing + 1);

  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [RingW-1:0] ring_ptr_t;

  // crossing phase
  logic started_q;
  phase_t phase_q;
  logic [CountW-1:0] xings_q;
  logic start;

  assign start = started_q ? (phase_q == '0) : strobe_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      phase_q   <= '0;
      xings_q   <= '0;
    end else begin
      if (start) begin
        started_q <= 1'b1;
        phase_q   <= phase_t'(1);
        if (xings_q != DecideXings) begin
          xings_q <= xings_q + CountW'(1);
        end
      end else if (started_q) begin
        phase_q <= (phase_q == phase_t'(CyclesPerXing - 1)) ? '0 : phase_q + phase_t'(1);
      end
    end
  end

  // marker and resync edges
  logic orbit_prev_q;
  logic resync_prev_q;
  logic marker_pend_q;
  logic resync_pend_q;
  logic orbit_edge;
  logic resync_edge;
  logic marker_apply;
  logic resync_apply;

  assign orbit_edge   = orbit_i && !orbit_prev_q;
  assign resync_edge  = resync_i && !resync_prev_q;
  assign marker_apply = start && (orbit_edge || marker_pend_q);
  assign resync_apply = start && (resync_edge || resync_pend_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orbit_prev_q  <= 1'b0;
      resync_prev_q <= 1'b0;
      marker_pend_q <= 1'b0;
      resync_pend_q <= 1'b0;
    end else begin
      orbit_prev_q  <= orbit_i;
      resync_prev_q <= resync_i;
      marker_pend_q <= !start && (marker_pend_q || orbit_edge);
      resync_pend_q <= !start && (resync_pend_q || resync_edge);
    end
  end

  // crossing tag
  logic rate_ready;
  xnum_t xnum_q;
  logic [31:0] orbit_q;
  logic bank_q;
  logic swap_pend_q;
  logic trig_en_q;
  logic resync_last_q;
  logic ready_q;
  logic tables_q;
  logic swap_apply;
  tag_t tag_next;
  logic [31:0] orbit_next;

  assign swap_apply = marker_apply && swap_pend_q;
  assign orbit_next = orbit_q + 32'(marker_apply);

  // the ready sampled for the crossing after a resync predates the lock drop,
  // so it is ignored to keep the guard up to the next marker crossing
  always_comb begin
    tag_next.xnum = (!started_q || marker_apply) ? '0 : xnum_q + xnum_t'(1);
    tag_next.first = marker_apply;
    tag_next.bank = bank_q ^ swap_apply;
    tag_next.trig_en = !resync_apply && (trig_en_q || (ready_q && tables_q && !resync_last_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xnum_q        <= '0;
      orbit_q       <= '0;
      bank_q        <= 1'b0;
      swap_pend_q   <= 1'b0;
      trig_en_q     <= 1'b0;
      resync_last_q <= 1'b0;
      ready_q       <= 1'b0;
      tables_q      <= 1'b0;
    end else begin
      ready_q     <= lnk_ready_i;
      tables_q    <= tables_ready_i && rate_ready;
      swap_pend_q <= (swap_pend_q && !(start && swap_apply)) || swap_req_i;
      if (start) begin
        xnum_q        <= tag_next.xnum;
        orbit_q       <= orbit_next;
        bank_q        <= tag_next.bank;
        trig_en_q     <= tag_next.trig_en;
        resync_last_q <= resync_apply;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xing_o <= '0;
    end else begin
      xing_o.start <= start;
      if (start) begin
        xing_o.resync <= resync_apply;
        xing_o.tag    <= tag_next;
      end
    end
  end

  // crossings in flight
  ring_ptr_t ring_wr_q;
  ring_ptr_t ring_rd_q;
  tag_t ring_tag_q[RingDepth];
  logic [31:0] ring_orbit_q[RingDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_wr_q <= '0;
    end else if (start) begin
      ring_wr_q <= ring_wr_q + ring_ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      ring_tag_q[ring_wr_q]   <= tag_next;
      ring_orbit_q[ring_wr_q] <= orbit_next;
    end
  end

  // decision schedule
  logic prepare;
  logic algo_due;
  logic decide;

  assign prepare  = started_q && phase_q == PreparePhase && xings_q >= PrepareXings;
  assign algo_due = started_q && phase_q == AlgoPhase && xings_q >= AlgoXings;
  assign decide   = started_q && phase_q == DecidePhase && xings_q >= DecideXings;

  tag_t info_tag_q;
  logic [31:0] info_orbit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_rd_q    <= '0;
      info_tag_q   <= '0;
      info_orbit_q <= '0;
    end else if (prepare) begin
      ring_rd_q    <= ring_rd_q + ring_ptr_t'(1);
      info_tag_q   <= ring_tag_q[ring_rd_q];
      info_orbit_q <= ring_orbit_q[ring_rd_q];
    end
  end

  // algorithm result of the crossing being decided
  logic algo_have_q;
  logic algo_or_q;
  logic [NumAlgos-1:0] algo_pre_q;
  logic [NumAlgos-1:0] algo_post_q;
  logic [NumAlgos-1:0] algo_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      algo_have_q <= 1'b0;
      algo_or_q   <= 1'b0;
      algo_pre_q  <= '0;
      algo_post_q <= '0;
      algo_pass_q <= '0;
    end else if (algo_i.valid) begin
      algo_have_q <= 1'b1;
      algo_or_q   <= algo_i.final_or;
      algo_pre_q  <= algo_i.pre;
      algo_post_q <= algo_i.post;
      algo_pass_q <= algo_i.pass;
    end else if (decide) begin
      algo_have_q <= 1'b0;
      algo_or_q   <= 1'b0;
      algo_pre_q  <= '0;
      algo_post_q <= '0;
      algo_pass_q <= '0;
    end
  end

  // trigger rules
  logic rule_veto;

  eul_tcs_rules u_rules (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .prepare_i(prepare),
      .push_i   (l1a_valid_o),
      .accept_i (l1a_accept_o),
      .bank_i   (info_tag_q.bank),
      .cfg_i    (cfg_i),
      .veto_o   (rule_veto)
  );

  // accept
  logic wanted;
  logic veto;
  logic accept;
  logic dead_q;

  assign wanted = algo_have_q && algo_or_q && info_tag_q.trig_en;
  assign veto   = daq_busy_i || derand_busy_i || rule_veto;
  assign accept = wanted && !veto;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1a_valid_o  <= 1'b0;
      l1a_accept_o <= 1'b0;
      l1a_xnum_o   <= '0;
      l1a_algo_o   <= '0;
      dead_q       <= 1'b0;
    end else begin
      l1a_valid_o  <= decide;
      l1a_accept_o <= decide && accept;
      l1a_xnum_o   <= decide ? info_tag_q.xnum : '0;
      l1a_algo_o   <= decide ? algo_post_q : '0;
      dead_q       <= decide && wanted && veto;
    end
  end

  logic [31:0] event_cnt_q;
  logic [31:0] dead_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_o <= '0;
    end else begin
      decision_o.valid <= decide;
      // a clear taken with the decision already counts this crossing after it
      if (decide) begin
        decision_o.accept    <= accept;
        decision_o.tag       <= info_tag_q;
        decision_o.event_num <= cnt_clear_i ? '0 : event_cnt_q;
        decision_o.orbit     <= info_orbit_q;
        decision_o.pre       <= algo_pre_q;
        decision_o.post      <= algo_post_q;
      end
    end
  end

  // counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_cnt_q <= '0;
      dead_cnt_q  <= '0;
    end else if (cnt_clear_i) begin
      event_cnt_q <= '0;
      dead_cnt_q  <= '0;
    end else begin
      event_cnt_q <= event_cnt_q + 32'(l1a_accept_o);
      dead_cnt_q  <= dead_cnt_q + 32'(dead_q);
    end
  end

  // rate counters
  eul_tcs_rate u_rate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .decide_i (decide),
      .pre_i    (algo_pre_q),
      .pass_i   (algo_pass_q),
      .clear_i  (cnt_clear_i),
      .rd_req_i (rate_req_i),
      .rd_word_i(rate_word_i),
      .rd_ack_o (rate_rsp_o.ack),
      .rd_data_o(rate_rsp_o.rdata),
      .ready_o  (rate_ready)
  );

  assign rate_ready_o = rate_ready;

  // status
  logic strobe_err;
  logic marker_off_q;
  logic resync_off_q;
  logic strobe_err_q;
  logic swap_applied_q;

  assign strobe_err = started_q && (strobe_i != (phase_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_off_q   <= 1'b0;
      resync_off_q   <= 1'b0;
      strobe_err_q   <= 1'b0;
      swap_applied_q <= 1'b0;
    end else begin
      marker_off_q   <= orbit_edge && !start;
      resync_off_q   <= resync_edge && !start;
      strobe_err_q   <= strobe_err;
      swap_applied_q <= start && swap_apply;
    end
  end

  always_comb begin
    status_o.active_bank       = bank_q;
    status_o.swap_applied      = swap_applied_q;
    status_o.trig_en           = trig_en_q;
    status_o.marker_off_strobe = marker_off_q;
    status_o.resync_off_strobe = resync_off_q;
    status_o.strobe_error      = strobe_err_q;
    status_o.xnum              = xnum_q;
    status_o.orbit             = orbit_q;
    status_o.event_cnt         = event_cnt_q;
    status_o.dead_cnt          = dead_cnt_q;
  end

  // schedule checks
  `EUL_ASSERT(XingPeriod, xing_o.start |=> !xing_o.start [* CyclesPerXing - 1] ##1 xing_o.start)
  `EUL_ASSERT(AlgoOnSchedule, algo_i.valid |-> algo_due)
  `EUL_ASSERT(AlgoTagMatches, algo_i.valid |-> algo_i.tag == info_tag_q)
  `EUL_ASSERT(AlgoEveryCrossing, algo_due |-> algo_i.valid)
  /* verilator lint_off TICKCOUNT */  // the latency checks look back one L1A latency
  `EUL_ASSERT(L1aAfterStart, l1a_valid_o |-> $past(xing_o.start, L1aLatency - 1))
  `EUL_ASSERT(L1aXnum, l1a_valid_o |-> l1a_xnum_o == $past(xing_o.tag.xnum, L1aLatency - 1))
  /* verilator lint_on TICKCOUNT */
  `EUL_ASSERT(L1aQuiet, !l1a_valid_o |-> !l1a_accept_o && l1a_xnum_o == '0 && l1a_algo_o == '0)
  `EUL_ASSERT(DecisionWithL1a, decision_o.valid == l1a_valid_o)
  `EUL_ASSERT(RingNotOverrun,
              started_q |-> ring_ptr_t'(ring_wr_q - ring_rd_q) <= ring_ptr_t'(InFlight))

`ifndef SYNTHESIS
  // swap requests seen two cycles back, and the bank they lead to
  logic swap_seen_q;
  logic swap_armed_q;
  logic expect_bank_q;
  logic swap_due;

  assign swap_due = xing_o.start && xing_o.tag.first && swap_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_seen_q   <= 1'b0;
      swap_armed_q  <= 1'b0;
      expect_bank_q <= 1'b0;
    end else begin
      swap_seen_q   <= swap_req_i;
      swap_armed_q  <= (swap_armed_q && !swap_due) || swap_seen_q;
      expect_bank_q <= expect_bank_q ^ swap_due;
    end
  end

  // crossings that want an accept, from the algorithm result of their own tag
  logic want_q;
  logic dead_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q      <= 1'b0;
      dead_seen_q <= 1'b0;
    end else begin
      if (algo_i.valid) begin
        want_q <= algo_i.final_or && algo_i.tag.trig_en;
      end else if (l1a_valid_o) begin
        want_q <= 1'b0;
      end
      dead_seen_q <= l1a_valid_o && want_q && !l1a_accept_o;
    end
  end
`endif

  // the bank changes only at a marker crossing, and at the first one after a request
  `EUL_ASSERT(SwapAtMarker, xing_o.start |-> xing_o.tag.bank == (expect_bank_q ^ swap_due))
  `EUL_ASSERT(AcceptOnlyWanted, l1a_accept_o |-> want_q)
  `EUL_ASSERT(AcceptNumbered, l1a_accept_o && !$past(cnt_clear_i)
                              |-> decision_o.event_num == status_o.event_cnt)

  // counters wrap at 32 bits, and a clear meeting an increment may keep it or not
  `EUL_ASSERT(EventCount, $past(cnt_clear_i) ? status_o.event_cnt <= 32'($past(l1a_accept_o)
              ) : status_o.event_cnt == $past(status_o.event_cnt) + 32'($past(l1a_accept_o)))
  `EUL_ASSERT(DeadCount, $past(cnt_clear_i)
              ? status_o.dead_cnt <= 32'(dead_seen_q) : status_o.dead_cnt == $past
              (status_o.dead_cnt) + 32'(dead_seen_q))

endmodule
