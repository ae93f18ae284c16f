`include "eul_assert.svh"

module daq_records
  import eul_pkg::*;
#(
    parameter int unsigned Records = NumRecords,
    parameter int unsigned Beats   = RecordBeats,
    parameter int unsigned BusyAt  = BusyRecords,
    parameter int unsigned Slots   = NumSlots
) (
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
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned TagW = 4;
  localparam int unsigned RecordWords = (Beats + 3) / 4;
  // beats sent from the last word of a record, which may be partly used
  localparam int unsigned LastWordBeats = Beats - 4 * (RecordWords - 1);
  localparam int unsigned WordIdxW = $clog2(RecordWords);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned RecPtrW = $clog2(Records);
  localparam int unsigned PendDepth = (L1aLatency - TVector) / CyclesPerXing + 2;
  localparam int unsigned ErrDepth = ErrToVector / CyclesPerXing + 2;
  localparam logic [4:0] LastWord = 5'(RecordWords - 1);
  // cycles a held record may wait for its next beat with tready high
  localparam int unsigned MaxIdle = RecordWords + 6;

  // cycles after the vector's phase at which the body burst and the header write
  // may run
  localparam int unsigned VecPhase = ErrToVector % CyclesPerXing;
  localparam int unsigned HdrFirst = (ErrToDecision + 1 + CyclesPerXing - VecPhase) % CyclesPerXing;
  localparam int unsigned HdrLast = (HdrFirst <= RecordWords - 1) ? RecordWords : HdrFirst;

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
      tvec.vtx       = '{found: 1'b1, bin: ZBinW'(vec_num_q)};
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

  eul_daq #(
      .Records(Records),
      .Beats  (Beats),
      .BusyAt (BusyAt),
      .Slots  (Slots)
  ) u_daq (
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
        beat_q <= (beat_q == BeatW'(Beats - 1)) ? '0 : beat_q + 1'b1;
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

  logic [2**SlotW-1:0] used;
  int owners;
  logic [4:0] reads;
  logic [4:0] head;
  logic [4:0] tail;

  logic [3:0] since_vector;

`ifdef CHECK_ORDER
  // crossing tag of every record held, by event number
  localparam int unsigned WordW = 4 * AxiDataW;
  localparam int unsigned RamDepth = 2 ** (SlotW + WordIdxW);

  logic [Records-1:0][TagW-1:0] accept_xnum_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      accept_xnum_q[RecPtrW'(accepts_q)] <= dec_num_q[TagW-1:0];
    end
  end

  // tags of the RAM words as the next read will see them, with a pending write
  // applied
  logic [RamDepth-1:0][TagW-1:0] ram_event;
  logic [RamDepth-1:0][TagW-1:0] ram_xnum;
  logic [RamDepth-1:0][TagW-1:0] ram_sums;
  logic [RamDepth-1:0][TagW:0] ram_vtx;

  always_comb begin
    for (int a = 0; a < RamDepth; a++) begin
      logic [WordW-1:0] word;
      word = u_daq.u_ram.g_model.mem_q[a];
      if (u_daq.ram_ce_q && u_daq.ram_we_q && 32'(u_daq.ram_addr_q) == a) begin
        word = u_daq.ram_wdata_q;
      end
      ram_event[a] = word[32+:TagW];
      ram_xnum[a]  = word[0+:TagW];
      ram_sums[a]  = word[3*AxiDataW+:TagW];
      ram_vtx[a]   = {word[3*AxiDataW+29], word[3*AxiDataW+24+:TagW]};
    end
  end

  function automatic logic [SlotW+WordIdxW-1:0] addr(logic [SlotW-1:0] slot, logic [4:0] word);
    return {slot, WordIdxW'(word)};
  endfunction

  // tags a word must carry at its place in the record with event number num, the
  // vertex of the header among them
  function automatic logic word_ok(logic [WordW-1:0] word, logic [4:0] index, logic [31:0] num,
                                   logic [Records-1:0][TagW-1:0] xnums);
    logic [TagW-1:0] xnum;
    xnum = xnums[RecPtrW'(num)];
    return (index != '0 || (word[32+:TagW] == num[TagW-1:0] && word[0+:TagW] == xnum &&
                            word[3*AxiDataW+29] && word[3*AxiDataW+24+:TagW] == xnum)) &&
        (index != LastWord || word[3*AxiDataW+:TagW] == xnum);
  endfunction

  logic [4:0] next_word;
  logic [4:0] position;
`endif

  // output buffer of eul_daq, a ring of BufWords words
  localparam int unsigned BufWords = 5;
  localparam int unsigned BufIdxW = $clog2(BufWords);
  localparam int unsigned BufCntW = $clog2(BufWords + 1);

  function automatic logic [BufIdxW-1:0] buf_at(logic [BufIdxW-1:0] first, int k);
    return BufIdxW'((32'(first) + k) % BufWords);
  endfunction

  function automatic logic [4:0] wrap(logic [4:0] value);
    return 5'(32'(value) % RecordWords);
  endfunction

  // word of the record that holds beat index beat, and the word after the
  // record when beat is past its end
  function automatic logic [4:0] word_of(logic [5:0] beat);
    return (32'(beat) >= Beats) ? 5'(RecordWords) : 5'(beat >> 2);
  endfunction

  function automatic logic [7:0] word_beats(logic last);
    return last ? 8'(LastWordBeats) : 8'd4;
  endfunction

  logic [5:0] next_beat;
  logic [7:0] pipe_beats;

  assign since_vector = 4'((32'(phase_q) + CyclesPerXing - VecPhase) % CyclesPerXing);

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // busy at the threshold, and every accept counted as held
      assert (records == held_q);
      assert (busy == (held_q >= 4'(BusyAt)));
      assert (!tvalid || held_q != '0);

      // tlast on the last beat only
      assert (!tvalid || tlast == (beat_q == BeatW'(Beats - 1)));

`ifdef CHECK_FLOW
      // queues of the unit against the schedule
      assert (phase_q < PhaseW'(CyclesPerXing) && 32'(beat_q) < Beats);
      assert (errs_waiting_q <= vector_wait_q + 3'd1);
      assert (3'(vectors_waiting_q) <= 3'(decision_wait_q) + 3'd1);
      assert (u_daq.err_cnt_q == 4'(errs_waiting_q));
      assert (32'(u_daq.err_wr_q) < ErrDepth && 32'(u_daq.err_rd_q) < ErrDepth);
      assert ((32'(u_daq.err_rd_q) + 32'(errs_waiting_q)) % ErrDepth == 32'(u_daq.err_wr_q));
      assert (u_daq.pend_cnt_q == 3'(vectors_waiting_q));
      assert (u_daq.pend_wr_q == u_daq.pend_rd_q + 2'(vectors_waiting_q));
      assert (!u_daq.burst_q || (5'(u_daq.burst_word_q) == 5'(since_vector) &&
                                 since_vector != '0 && 32'(since_vector) < RecordWords));
      assert (!u_daq.hdr_valid_q || (32'(since_vector) >= HdrFirst && 32'(since_vector) <= HdrLast));

      // every slot in use belongs to exactly one pending crossing, header or record
      assert (u_daq.rec_cnt_q <= 4'(Records));
      assert (u_daq.rec_wr_q == u_daq.rec_rd_q + RecPtrW'(u_daq.rec_cnt_q));
      used   = '0;
      owners = 0;
      for (int i = 0; i < PendDepth; i++) begin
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
      for (int j = 0; j < Records; j++) begin
        if (j < 32'(u_daq.rec_cnt_q)) begin
          assert (!used[u_daq.rec_q[u_daq.rec_rd_q+RecPtrW'(j)]]);
          used[u_daq.rec_q[u_daq.rec_rd_q+RecPtrW'(j)]] = 1'b1;
          owners += 1;
        end
      end
      assert ((used >> Slots) == '0 && (Slots'(used) & u_daq.free_q) == '0);
      assert (owners == 32'($countones(~u_daq.free_q)));

      // words between the record queue and the pins, with the last word of
      // each record marked, and the records they still hold
      reads = 5'(u_daq.ram_ce_q && !u_daq.ram_we_q);
      next_beat = 6'(beat_q) + 6'(tvalid);
      head = wrap(word_of(next_beat));
      assert (!u_daq.ram_last_q || (u_daq.ram_ce_q && !u_daq.ram_we_q));
      assert (!u_daq.rd_last_q || u_daq.rd_valid_q);
      assert (u_daq.buf_cnt_q <= BufCntW'(BufWords));
      assert (reads + 5'(u_daq.rd_valid_q) + 5'(u_daq.buf_cnt_q) <= 5'(BufWords));
      assert (32'(u_daq.buf_rd_q) < BufWords);
      assert (u_daq.buf_wr_q == buf_at(u_daq.buf_rd_q, 32'(u_daq.buf_cnt_q)));
      assert (u_daq.beat_q == ((32'(next_beat) >= Beats) ? 2'd0 : 2'(next_beat)));
      tail = 5'(tvalid && tlast);
      pipe_beats = '0;
      for (int k = 0; k < BufWords; k++) begin
        if (k < 32'(u_daq.buf_cnt_q)) begin
          assert (u_daq.buf_last_q[buf_at(u_daq.buf_rd_q, k)] == (wrap(head + 5'(k)) == LastWord));
          tail += 5'(u_daq.buf_last_q[buf_at(u_daq.buf_rd_q, k)]);
          pipe_beats += word_beats(u_daq.buf_last_q[buf_at(u_daq.buf_rd_q, k)]);
        end
      end
      if (u_daq.rd_valid_q) begin
        assert (u_daq.rd_last_q == (wrap(head + 5'(u_daq.buf_cnt_q)) == LastWord));
        tail += 5'(u_daq.rd_last_q);
        pipe_beats += word_beats(u_daq.rd_last_q);
      end
      if (reads != '0) begin
        assert (u_daq.ram_last_q == (wrap(
            head + 5'(u_daq.buf_cnt_q) + 5'(u_daq.rd_valid_q)
        ) == LastWord));
        tail += 5'(u_daq.ram_last_q);
        pipe_beats += word_beats(u_daq.ram_last_q);
      end
      assert (5'(u_daq.rd_word_q) == wrap(
          head + 5'(u_daq.buf_cnt_q) + 5'(u_daq.rd_valid_q) + reads
      ));
      assert (5'(held_q) == 5'(u_daq.hdr_valid_q) + 5'(u_daq.rec_cnt_q) + tail);
      assert (u_daq.beat_q == '0 || u_daq.buf_cnt_q != '0);
      assert (u_daq.rec_cnt_q != '0 || u_daq.rd_word_q == '0);
      assert (8'(Beats) * 8'(held_q) - 8'(beat_q) == 8'(tvalid) + pipe_beats - 8'(u_daq.beat_q) +
              8'(Beats) * 8'(u_daq.rec_cnt_q) - 8'd4 * 8'(u_daq.rd_word_q) +
              8'(Beats) * 8'(u_daq.hdr_valid_q));
      assert (u_daq.held_q == held_q && held_q <= 4'(BusyAt));

`ifdef CHECK_ORDER
      // event numbers and crossing tags of every record held, in the header
      // register, in the RAM and on the way to the pins
      assert (accepts_q == delivered_q + 32'(held_q));
      assert (vec_num_q == dec_num_q + xnum_t'(vectors_waiting_q));
      assert (tvec_hold_q.sums.met2[TagW-1:0] == tvec_hold_q.tag.xnum[TagW-1:0]);
      assert (!u_daq.burst_q || tvec_hold_q.tag.xnum == vec_num_q - 1'b1);
      for (int i = 0; i < PendDepth; i++) begin
        if (i < 32'(vectors_waiting_q)) begin
          assert (u_daq.pend_q[u_daq.pend_rd_q+2'(i)].xnum == dec_num_q + xnum_t'(i));
          assert (u_daq.pend_q[u_daq.pend_rd_q+2'(i)].vtx ==
                  vtx_t'{found: 1'b1, bin: ZBinW'(dec_num_q + xnum_t'(i))});
          assert ((u_daq.burst_q && u_daq.burst_slot_q == u_daq.pend_q[u_daq.pend_rd_q+2'(i)].slot &&
                   32'(i) + 1 == 32'(vectors_waiting_q)) ||
                  ram_sums[addr(u_daq.pend_q[u_daq.pend_rd_q+2'(i)].slot, LastWord)] ==
                  dec_num_q[TagW-1:0] + TagW'(i));
        end
      end
      if (u_daq.hdr_valid_q) begin
        assert (u_daq.hdr_q.event_num[TagW-1:0] == TagW'(accepts_q - 1));
        assert (u_daq.hdr_q.xnum[TagW-1:0] == accept_xnum_q[RecPtrW'(accepts_q-1)]);
        assert (u_daq.hdr_q.vtx.found && u_daq.hdr_q.vtx.bin[TagW-1:0] == u_daq.hdr_q.xnum[TagW-1:0]);
        assert ((u_daq.burst_q && u_daq.burst_slot_q == u_daq.hdr_q.slot &&
                 vectors_waiting_q == '0 && u_daq.hdr_q.xnum == tvec_hold_q.tag.xnum) ||
                ram_sums[addr(u_daq.hdr_q.slot, LastWord)] == u_daq.hdr_q.xnum[TagW-1:0]);
      end
      for (int j = 0; j < Records; j++) begin
        if (j < 32'(u_daq.rec_cnt_q)) begin
          assert (!(u_daq.burst_q && u_daq.burst_slot_q == u_daq.rec_q[u_daq.rec_rd_q+RecPtrW'(j)]));
          assert (ram_event[addr(u_daq.rec_q[u_daq.rec_rd_q+RecPtrW'(j)], '0)] ==
                  TagW'(delivered_q + 32'(tail) + 32'(j)));
          assert (ram_xnum[addr(u_daq.rec_q[u_daq.rec_rd_q+RecPtrW'(j)], '0)] ==
                  accept_xnum_q[RecPtrW'(delivered_q + 32'(tail) + 32'(j))]);
          assert (ram_vtx[addr(u_daq.rec_q[u_daq.rec_rd_q+RecPtrW'(j)], '0)] ==
                  {1'b1, accept_xnum_q[RecPtrW'(delivered_q + 32'(tail) + 32'(j))]});
          assert (ram_sums[addr(u_daq.rec_q[u_daq.rec_rd_q+RecPtrW'(j)], LastWord)] ==
                  accept_xnum_q[RecPtrW'(delivered_q + 32'(tail) + 32'(j))]);
        end
      end
      if (u_daq.ram_ce_q && u_daq.ram_we_q) begin
        if (u_daq.ram_addr_q[WordIdxW-1:0] == '0) begin
          assert (u_daq.rec_cnt_q != '0 &&
                  u_daq.ram_addr_q[WordIdxW+:SlotW] == u_daq.rec_q[u_daq.rec_wr_q-1'b1]);
        end else begin
          assert (u_daq.ram_addr_q[WordIdxW+:SlotW] == u_daq.burst_slot_q);
        end
      end

      // words on the way out, each at its place counted from the record at
      // the pins
      next_word = word_of(next_beat);
      assert (5'(tail) * 5'(RecordWords) == next_word + 5'(u_daq.buf_cnt_q) +
              5'(u_daq.rd_valid_q) + reads - 5'(u_daq.rd_word_q));
      for (int k = 0; k < BufWords; k++) begin
        if (k < 32'(u_daq.buf_cnt_q)) begin
          position = next_word + 5'(k);
          assert (word_ok(u_daq.buf_q[buf_at(u_daq.buf_rd_q, k)], wrap(position),
                          delivered_q + 32'(position) / RecordWords, accept_xnum_q));
        end
      end
      if (u_daq.rd_valid_q) begin
        position = next_word + 5'(u_daq.buf_cnt_q);
        assert (word_ok(u_daq.u_ram.g_model.rdata_q, wrap(position),
                        delivered_q + 32'(position) / RecordWords, accept_xnum_q));
      end
      if (reads != '0) begin
        position = next_word + 5'(u_daq.buf_cnt_q) + 5'(u_daq.rd_valid_q);
        assert (5'(u_daq.ram_addr_q[WordIdxW-1:0]) == wrap(position));
        assert (word_ok(u_daq.u_ram.g_model.mem_q[u_daq.ram_addr_q], wrap(position),
                        delivered_q + 32'(position) / RecordWords, accept_xnum_q));
      end
      if (tvalid && beat_q == '0) begin
        assert (tdata[0+:TagW] == accept_xnum_q[RecPtrW'(delivered_q)]);
      end
      if (tvalid && beat_q == BeatW'(Beats - 1)) begin
        assert (tdata[0+:TagW] == accept_xnum_q[RecPtrW'(delivered_q)]);
      end
      if (tvalid && beat_q == BeatW'(3)) begin
        assert (tdata[29] && tdata[24+:TagW] == accept_xnum_q[RecPtrW'(delivered_q)]);
      end
      if (beat_q != '0) begin
        assert (head_xnum_q == accept_xnum_q[RecPtrW'(delivered_q)]);
      end
`endif
`endif
`ifdef CHECK_ORDER
      // a held record moves on while the sink is ready
      assert (idle_q < 4'(MaxIdle));

      // records leave in accept order, each with the body of its own crossing;
      // the low bits of the event and crossing numbers name a record among
      // the records that can be held
      assert (!(tvalid && beat_q == '0) || tdata[32+:TagW] == delivered_q[TagW-1:0]);
      assert (!(tvalid && beat_q == BeatW'(Beats - 1)) || tdata[TagW-1:0] == head_xnum_q);
      assert (!(tvalid && beat_q == BeatW'(3)) || (tdata[29] && tdata[24+:TagW] == head_xnum_q));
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

`ifdef COVER_ORDER
  // highest slot expected: with two-word records the output buffer takes two
  // whole records and frees their slots, so when a vector comes the other
  // held record and the pending crossings fill at most slots 0 to 2
  localparam int unsigned TopSlot = BusyAt + DecisionWaitMax - BufWords / RecordWords;

  logic top_slot_q;
  logic slot_wrap_q;
  logic [31:0] headers_q;
  logic [31:0] reads_done_q;
  logic pointers_wrapped;
  logic stalled_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      top_slot_q   <= 1'b0;
      slot_wrap_q  <= 1'b0;
      headers_q    <= '0;
      reads_done_q <= '0;
    end else begin
      if (tvec.valid && 32'(u_daq.free_slot) == TopSlot) begin
        top_slot_q <= 1'b1;
      end
      if (tvec.valid && u_daq.free_slot == '0 && top_slot_q) begin
        slot_wrap_q <= 1'b1;
      end
      headers_q    <= headers_q + 32'(u_daq.wr_head);
      reads_done_q <= reads_done_q + 32'(u_daq.rd_done);
    end
  end

  // both record pointers past their wrap, and the busy threshold's records
  // held under backpressure
  assign pointers_wrapped = headers_q > Records && reads_done_q > Records;
  assign stalled_full = held_q == 4'(BusyAt) && tvalid && !m_axis_tready_i;

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (stalled_full);
      cover (top_slot_q);
      cover (slot_wrap_q);
      cover (pointers_wrapped);
      cover (stalled_full && pointers_wrapped);
    end
  end
`endif

endmodule
