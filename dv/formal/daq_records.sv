`include "eul_assert.svh"

module daq_records
  import eul_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input lane_err_t       lane_err_any_i,
    input decision_t       decision_any_i,
    input logic            m_axis_tready_i,
    input logic      [2:0] vector_wait_i,
    input logic      [1:0] decision_wait_i
);

  localparam int unsigned ErrToVector = TVector - TLaneErr;
  localparam int unsigned ErrToDecision = L1aLatency - TLaneErr;
  localparam int unsigned PhaseW = $clog2(CyclesPerXing);
  localparam int unsigned BeatW = $clog2(RecordBeats);
  // cycles a held record may wait for its next beat with tready high
  localparam int unsigned MaxIdle = 12;
  localparam int unsigned TagW = 4;

  // reset in the first cycle, then free
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // the crossing schedule of the unit: lane errors, then the vector and the
  // decision of the same crossing at their fixed distances
  logic [PhaseW-1:0] phase_q;
  xnum_t err_num_q;
  xnum_t vec_num_q;
  xnum_t dec_num_q;
  logic [31:0] accepts_q;
  logic busy_prev_q;
  logic err_now;
  logic vec_now;
  logic dec_now;

  // the vector and the decision may come whole crossings earlier than in the
  // chip, which reaches full queues in fewer cycles; the chip's distances are
  // among the choices
  localparam int unsigned VectorWaitMax = ErrToVector / CyclesPerXing;
  localparam int unsigned DecisionWaitMax = (ErrToDecision - ErrToVector) / CyclesPerXing;

  logic [2:0] vector_wait_q;
  logic [1:0] decision_wait_q;
  logic [2:0] errs_waiting_q;
  logic [1:0] vectors_waiting_q;

  always @(posedge clk_i) begin
    if (init_q) begin
      vector_wait_q   <= vector_wait_i;
      decision_wait_q <= decision_wait_i;
    end
    assume (32'(vector_wait_q) <= VectorWaitMax && 32'(decision_wait_q) <= DecisionWaitMax);
  end

  // a vector leaves once the lane errors of as many crossings as it waits
  // have arrived, and a decision likewise after vectors
  assign err_now = phase_q == '0;
  assign vec_now = phase_q == PhaseW'(ErrToVector % CyclesPerXing) &&
      errs_waiting_q > vector_wait_q;
  assign dec_now = phase_q == PhaseW'(ErrToDecision % CyclesPerXing) &&
      3'(vectors_waiting_q) > 3'(decision_wait_q);

  tvec_t tvec;
  tvec_t tvec_hold_q;
  lane_err_t lane_err;
  decision_t decision;

  // the vector holds its data until the next one, as eul_gdl does
  always_comb begin
    lane_err = lane_err_any_i;
    lane_err.valid = err_now;
    lane_err.tag.xnum = err_num_q;

    tvec = vec_now ? '0 : tvec_hold_q;
    tvec.valid = vec_now;
    if (vec_now) begin
      tvec.tag.xnum  = vec_num_q;
      tvec.sums.met2 = 32'(vec_num_q);
    end

    decision = '0;
    decision.valid = dec_now;
    decision.accept = dec_now && decision_any_i.accept && !busy_prev_q;
    decision.tag.xnum = dec_num_q;
    decision.event_num = accepts_q;
  end

  logic busy;
  logic [3:0] records;
  logic tvalid;
  logic [AxiDataW-1:0] tdata;
  logic tlast;

  eul_daq u_daq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tvec_i         (tvec),
      .lane_err_i     (lane_err),
      .decision_i     (decision),
      .busy_o         (busy),
      .records_o      (records),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast)
  );

  // records at the ports
  logic accept;
  logic transfer;
  logic done;
  logic [3:0] held_q;
  logic [31:0] delivered_q;
  logic [BeatW-1:0] beat_q;
  logic [TagW-1:0] head_xnum_q;
  logic [3:0] idle_q;

  assign accept   = decision.valid && decision.accept;
  assign transfer = tvalid && m_axis_tready_i;
  assign done     = transfer && tlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      errs_waiting_q <= '0;
      vectors_waiting_q <= '0;
      err_num_q <= '0;
      vec_num_q <= '0;
      dec_num_q <= '0;
      accepts_q <= '0;
      busy_prev_q <= 1'b0;
      tvec_hold_q <= '0;
      held_q <= '0;
      delivered_q <= '0;
      beat_q <= '0;
      head_xnum_q <= '0;
      idle_q <= '0;
    end else begin
      phase_q <= (phase_q == PhaseW'(CyclesPerXing - 1)) ? '0 : phase_q + 1'b1;
      errs_waiting_q <= errs_waiting_q + 3'(err_now) - 3'(vec_now);
      vectors_waiting_q <= vectors_waiting_q + 2'(vec_now) - 2'(dec_now);
      err_num_q <= err_num_q + xnum_t'(err_now);
      vec_num_q <= vec_num_q + xnum_t'(vec_now);
      dec_num_q <= dec_num_q + xnum_t'(dec_now);
      accepts_q <= accepts_q + 32'(accept);
      busy_prev_q <= busy;
      if (vec_now) begin
        tvec_hold_q <= tvec;
      end
      held_q <= held_q + 4'(accept) - 4'(done);
      delivered_q <= delivered_q + 32'(done);
      if (transfer) begin
        beat_q <= (beat_q == BeatW'(RecordBeats - 1)) ? '0 : beat_q + 1'b1;
        if (beat_q == '0) begin
          head_xnum_q <= tdata[TagW-1:0];
        end
      end
      if (held_q != '0 && !tvalid && m_axis_tready_i) begin
        idle_q <= idle_q + 1'b1;
      end else begin
        idle_q <= '0;
      end
    end
  end

  logic [15:0] used;
  int owners;
  logic [4:0] reads;
  logic [4:0] head;
  logic [4:0] tail;

  function automatic logic [4:0] mod6(logic [4:0] value);
    if (value >= 5'd12) begin
      return value - 5'd12;
    end else if (value >= 5'd6) begin
      return value - 5'd6;
    end
    return value;
  endfunction

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // busy at six records held, and every accept counted as held
      assert (records == held_q);
      assert (busy == (held_q >= 4'(BusyRecords)));
      assert (!tvalid || held_q != '0);

      // 24 beats per record, tlast on the last only
      assert (!tvalid || tlast == (beat_q == BeatW'(RecordBeats - 1)));

`ifdef CHECK_FLOW
      // queues of the unit against the schedule
      assert (phase_q < PhaseW'(CyclesPerXing) && 32'(beat_q) < RecordBeats);
      assert (errs_waiting_q <= vector_wait_q + 3'd1);
      assert (3'(vectors_waiting_q) <= 3'(decision_wait_q) + 3'd1);
      assert (u_daq.err_cnt_q == 4'(errs_waiting_q));
      assert (u_daq.err_wr_q < 3'd6 && u_daq.err_rd_q < 3'd6);
      assert (mod6(5'(u_daq.err_rd_q) + 5'(errs_waiting_q)) == 5'(u_daq.err_wr_q));
      assert (u_daq.pend_cnt_q == 3'(vectors_waiting_q));
      assert (u_daq.pend_wr_q == u_daq.pend_rd_q + 2'(vectors_waiting_q));
      assert (!u_daq.burst_q || 32'(u_daq.burst_word_q) == (32'(phase_q) + 3) % 10);
      assert (!u_daq.burst_q || phase_q >= 4'd8 || phase_q <= 4'd2);
      assert (!u_daq.hdr_valid_q || phase_q == 4'd2 || phase_q == 4'd3);

      // every slot in use belongs to exactly one pending crossing, header or record
      assert (u_daq.rec_cnt_q <= 4'(NumRecords));
      assert (u_daq.rec_wr_q == u_daq.rec_rd_q + 3'(u_daq.rec_cnt_q));
      used   = '0;
      owners = 0;
      for (int i = 0; i < 4; i++) begin
        if (i < 32'(vectors_waiting_q)) begin
          assert (u_daq.pend_q[u_daq.pend_rd_q+2'(i)].has_slot);
          assert (!used[u_daq.pend_q[u_daq.pend_rd_q+2'(i)].slot]);
          used[u_daq.pend_q[u_daq.pend_rd_q+2'(i)].slot] = 1'b1;
          owners += 1;
        end
      end
      if (u_daq.hdr_valid_q) begin
        assert (!used[u_daq.hdr_q.slot]);
        used[u_daq.hdr_q.slot] = 1'b1;
        owners += 1;
      end
      for (int j = 0; j < NumRecords; j++) begin
        if (j < 32'(u_daq.rec_cnt_q)) begin
          assert (!used[u_daq.rec_q[u_daq.rec_rd_q+3'(j)]]);
          used[u_daq.rec_q[u_daq.rec_rd_q+3'(j)]] = 1'b1;
          owners += 1;
        end
      end
      assert (used[15:12] == '0 && (used[11:0] & u_daq.free_q) == '0);
      assert (owners == 32'($countones(~u_daq.free_q)));

      // words between the record queue and the pins, with the last word of
      // each record marked, and the records they still hold
      reads = 5'(u_daq.ram_ce_q && !u_daq.ram_we_q);
      head  = mod6(5'((5'(beat_q) + 5'(tvalid)) >> 2));
      assert (!u_daq.ram_last_q || (u_daq.ram_ce_q && !u_daq.ram_we_q));
      assert (!u_daq.rd_last_q || u_daq.rd_valid_q);
      assert (u_daq.buf_cnt_q <= 2'd2);
      assert (reads + 5'(u_daq.rd_valid_q) + 5'(u_daq.buf_cnt_q) <= 5'd2);
      assert (u_daq.buf_wr_q == (u_daq.buf_rd_q ^ u_daq.buf_cnt_q[0]));
      assert (u_daq.beat_q == 2'(32'(beat_q) + 32'(tvalid)));
      tail = 5'(tvalid && tlast);
      for (int k = 0; k < 2; k++) begin
        if (k < 32'(u_daq.buf_cnt_q)) begin
          assert (u_daq.buf_last_q[u_daq.buf_rd_q^1'(k)] == (mod6(head + 5'(k)) == 5'd5));
          tail += 5'(u_daq.buf_last_q[u_daq.buf_rd_q^1'(k)]);
        end
      end
      if (u_daq.rd_valid_q) begin
        assert (u_daq.rd_last_q == (mod6(head + 5'(u_daq.buf_cnt_q)) == 5'd5));
        tail += 5'(u_daq.rd_last_q);
      end
      if (reads != '0) begin
        assert (u_daq.ram_last_q == (mod6(
            head + 5'(u_daq.buf_cnt_q) + 5'(u_daq.rd_valid_q)
        ) == 5'd5));
        tail += 5'(u_daq.ram_last_q);
      end
      assert (5'(u_daq.rd_word_q) == mod6(
          head + 5'(u_daq.buf_cnt_q) + 5'(u_daq.rd_valid_q) + reads
      ));
      assert (5'(held_q) == 5'(u_daq.hdr_valid_q) + 5'(u_daq.rec_cnt_q) + tail);
      assert (u_daq.beat_q == '0 || u_daq.buf_cnt_q != '0);
      assert (u_daq.rec_cnt_q != '0 || u_daq.rd_word_q == '0);
      assert (8'(RecordBeats) * 8'(held_q) - 8'(beat_q) == 8'(tvalid) +
              8'd4 * 8'(u_daq.buf_cnt_q) - 8'(u_daq.beat_q) +
              8'd4 * (8'(u_daq.rd_valid_q) + 8'(reads)) +
              8'd4 * (8'd6 * 8'(u_daq.rec_cnt_q) - 8'(u_daq.rd_word_q)) +
              8'(RecordBeats) * 8'(u_daq.hdr_valid_q));
      assert (u_daq.held_q == held_q && held_q <= 4'(BusyRecords));
`endif
`ifdef CHECK_ORDER
      // a held record moves on while the sink is ready
      assert (idle_q < 4'(MaxIdle));

      // records leave in accept order, each with the body of its own crossing;
      // the low bits of the event and crossing numbers name a record among
      // the eight that can be held
      assert (!(tvalid && beat_q == '0) || tdata[32+:TagW] == delivered_q[TagW-1:0]);
      assert (!(tvalid && beat_q == BeatW'(RecordBeats - 1)) || tdata[TagW-1:0] == head_xnum_q);
`endif

    end
    if (!init_q && rst_ni && $past(rst_ni) && $past(tvalid && !m_axis_tready_i)) begin
      assert (tvalid && tlast == $past(tlast));
`ifdef CHECK_ORDER
      assert (tdata[32+:TagW] == $past(tdata[32+:TagW]) &&
              tdata[TagW-1:0] == $past(tdata[TagW-1:0]));
`endif
    end
  end

endmodule
