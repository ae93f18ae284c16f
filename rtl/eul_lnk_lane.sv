`include "eul_assert.svh"

module eul_lnk_lane
  import eul_pkg::*;
  import eul_lnk_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  lane_word_t   data_i,
    input  logic         valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // crossing tags and flags in the timebase serve the row header only
    input  lnk_time_t    time_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         en_i,
    input  logic         err_clear_i,
    input  logic         cnt_clear_i,
    input  logic         play_i,
    input  logic         play_part_i,
    input  payload_t     play_word_i,
    output payload_t     payload_o,
    output lane_word_t   word_o,
    output logic         part_o,
    output logic         err_o,
    output logic         err_parity_o,
    output logic         locked_o,
    output lane_status_t status_o
);

  localparam int unsigned IdxW = 4;
  // side bits held until the crossing number is complete, then the crc bits
  localparam int unsigned SideHoldW = SideCrcLsb - 1;
  localparam int unsigned XnumWord = (SideXnumLsb + XnumW - 1) / SideW;
  localparam logic [IdxW-1:0] XnumIdx = IdxW'(XnumWord);
  // the timebase shows the crossings of the cycle two before the word being
  // checked, which for the crossing number is a cycle after the frame start
  // plus XnumWord - 1, and for the frame end FrameWords - 2
  localparam logic [3:0] XnumNextPhase = 4'(CyclesPerXing + 1 - XnumWord);
  localparam logic [3:0] EndLastCur = 4'(CyclesPerXing + 1 - FrameWords);
  localparam logic [3:0] EndLastPrev = EndLastCur + 4'(CyclesPerXing);
  localparam logic [IdxW-1:0] LastIdx = IdxW'(FrameWords - 1);
  localparam logic [3:0] SkewWrap = 4'(CyclesPerXing);
  // a lock or error lands this many cycles after the first word of its frame,
  // and one that lands at or before the word-0 read of its own crossing must
  // wait for the next read
  localparam int unsigned ResultDelay = FrameWords + 1;
  localparam logic [3:0] LastEarlyLock = 4'(TLnkRead - ResultDelay);
  localparam logic [3:0] LastEarlyErr = LastEarlyLock - 1'b1;
  localparam logic [LaneErrCntW-1:0] ErrCntMax = '1;

  function automatic logic [15:0] crc_update(logic [15:0] crc, lane_word_t data);
    logic [15:0] c;
    logic feedback;
    c = crc;
    for (int i = LaneWordW - 1; i >= 0; i--) begin
      feedback = c[15] ^ data[i];
      c = {c[14:0], 1'b0} ^ (feedback ? CrcPoly : 16'h0000);
    end
    return c;
  endfunction

  // the crc field itself is covered as zero
  function automatic lane_word_t crc_data(lane_word_t word, logic [IdxW-1:0] idx);
    lane_word_t w;
    w = word;
    for (int j = 0; j < SideW; j++) begin
      if (SideW * idx + j >= SideCrcLsb) begin
        w[PayloadW+j] = 1'b0;
      end
    end
    return w;
  endfunction

  // input register
  lane_word_t word_q;
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q  <= '0;
      valid_q <= 1'b0;
    end else begin
      word_q  <= data_i;
      valid_q <= valid_i;
    end
  end

  // lane buffer
  lane_word_t buf_word;
  logic [3:0] skew_q;

  eul_ram_1r1w #(
      .Depth(LaneBufDepth),
      .Width(LaneWordW)
  ) u_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .waddr_i(time_i.waddr),
      .wdata_i(word_q),
      .re_i   (1'b1),
      .raddr_i(time_i.rbase + BufAddrW'(skew_q)),
      .rdata_o(buf_word)
  );

  // frame state
  logic busy_q, busy_d;
  logic tentative_q, tentative_d;
  logic locked_q, locked_d;
  logic lock_new_q, lock_new_d;
  logic [IdxW-1:0] idx_q, idx_d;
  logic [PhaseW-1:0] start_phase_q, start_phase_d;
  logic [15:0] crc_q, crc_d;
  logic [SideHoldW-1:0] side_q, side_d;
  logic all_valid_q, all_valid_d;
  logic [CyclesPerXing-1:0] bad_q, bad_d;
  logic [3:0] skew_d;
  logic frame_err_d, frame_err_q;
  logic drain_q;
  logic marked_q, marked_d;
  logic [CyclesPerXing-1:0] bad_kept;
  logic err_parity_d, err_parity_q;

  logic confirm, busy, start, active, last;
  logic [IdxW-1:0] idx;
  logic [15:0] crc_next;
  logic all_valid_next;
  logic [SideW*(XnumWord+1)-1:0] side_head;
  xnum_t frame_xnum;
  logic xnum_word;
  logic same_q, same_d;
  logic prev_q, prev_d;
  logic twin_q, twin_d;
  logic [15:0] frame_crc;
  logic crc_ok;
  xnum_t hunt_xnum, hunt_xnum_m1;
  logic hunt_repeated;
  logic hunt_pass;
  logic [3:0] hunt_skew;
  logic [CyclesPerXing-1:0] bad_marked;
  xnum_t expect_xnum;
  logic end_parity;

  // a start is taken at once and confirmed a cycle later, when the phase
  // and alignment of its cycle are known
  assign confirm = time_i.aligned && (time_i.marker || !bad_q[time_i.phase]);
  assign busy = busy_q && !(tentative_q && !confirm);
  assign start = !locked_q && !busy && valid_q && word_q[PayloadW+SideStartBit];
  assign active = busy || start;
  assign idx = busy ? idx_q : '0;
  assign last = active && (idx == LastIdx);

  assign crc_next = crc_update((idx == '0) ? CrcInit : crc_q, crc_data(word_q, idx));
  assign all_valid_next = ((idx == '0) || all_valid_q) && valid_q;

  // side bits: S[0] to S[11] in words 0 to 3, then S[14] to S[26] in the
  // same places from word 4 on
  assign side_head = {word_q[PayloadW+:SideW], side_q[SideW*XnumWord-1:0]};
  assign frame_xnum = side_head[SideXnumLsb+:XnumW];
  assign frame_crc = {word_q[PayloadW+:SideW], side_q};
  assign crc_ok = (crc_next == frame_crc);
  assign xnum_word = active && (idx == XnumIdx);

  // hunt: the frame belongs to the crossing of its first word or the one before
  assign hunt_xnum = (start_phase_q >= XnumNextPhase) ? time_i.xing[1].tag.xnum :
      time_i.xing[0].tag.xnum;
  assign hunt_xnum_m1 = (start_phase_q >= XnumNextPhase) ? time_i.xnum_m1[1] : time_i.xnum_m1[0];
  assign hunt_repeated = (start_phase_q >= XnumNextPhase) ? time_i.xing[1].repeated :
      time_i.xing[0].repeated;

  // where the crossing of the first word repeats the number of the one
  // before, a frame of that number starting early in the crossing fits two
  // skews in the window, so it neither locks nor marks its phase and a later
  // frame settles the skew
  assign hunt_pass = all_valid_next && crc_ok && (same_q || prev_q) && !(same_q && twin_q);
  assign hunt_skew = same_q ? start_phase_q : start_phase_q + SkewWrap;

  // locked: the crossing of the frame
  assign expect_xnum = (skew_q >= XnumNextPhase) ? time_i.xing[1].tag.xnum :
      time_i.xing[0].tag.xnum;

  // marks are cleared at a marker crossing, except one set by a candidate
  // that ended in the marker cycle itself
  always_comb begin
    bad_kept = bad_q;
    if (time_i.marker) begin
      bad_kept = '0;
      bad_kept[start_phase_q] = marked_q;
    end
    bad_marked = bad_kept;
    bad_marked[start_phase_q] = 1'b1;
  end

  // parity of the crossing of the frame ending now
  always_comb begin
    if (skew_q <= EndLastCur) begin
      end_parity = time_i.xing[0].parity;
    end else if (skew_q <= EndLastPrev) begin
      end_parity = time_i.xing[1].parity;
    end else begin
      end_parity = time_i.xing[2].parity;
    end
  end

  always_comb begin
    busy_d = busy_q;
    tentative_d = 1'b0;
    locked_d = locked_q;
    lock_new_d = lock_new_q;
    idx_d = idx_q;
    start_phase_d = start_phase_q;
    crc_d = crc_q;
    side_d = side_q;
    same_d = same_q;
    prev_d = prev_q;
    twin_d = twin_q;
    all_valid_d = all_valid_q;
    bad_d = bad_kept;
    marked_d = 1'b0;
    skew_d = skew_q;
    frame_err_d = 1'b0;
    err_parity_d = err_parity_q;

    if (tentative_q && confirm) begin
      start_phase_d = time_i.phase;
    end

    if (time_i.rd0) begin
      lock_new_d = 1'b0;
    end

    if (active) begin
      crc_d = crc_next;
      if (idx < XnumIdx) begin
        side_d[SideW*idx+:SideW] = word_q[PayloadW+:SideW];
      end else if (idx == XnumIdx) begin
        side_d[0] = word_q[PayloadW+SideW-1];
      end else if (idx != LastIdx) begin
        side_d[SideW*(32'(idx)-XnumWord)-2+:SideW] = word_q[PayloadW+:SideW];
      end
      all_valid_d = all_valid_next;
      idx_d = last ? '0 : idx + 1'b1;
      tentative_d = start;
    end

    if (xnum_word) begin
      if (locked_q) begin
        same_d = side_head[SideStartBit] && (frame_xnum == expect_xnum);
      end else begin
        same_d = (frame_xnum == hunt_xnum);
      end
      prev_d = (frame_xnum == hunt_xnum_m1) && (start_phase_q <= 4'(MaxSkew - CyclesPerXing));
      twin_d = hunt_repeated && (start_phase_q <= 4'(MaxSkew - CyclesPerXing));
    end

    // after a lock drop the frame ending in the next cycle is still checked
    if (locked_q || drain_q) begin
      busy_d = locked_q;
      if (last) begin
        frame_err_d  = !same_q || !all_valid_next || !crc_ok;
        err_parity_d = end_parity;
      end
    end else if (last) begin
      busy_d = hunt_pass;
      if (hunt_pass) begin
        locked_d = 1'b1;
        lock_new_d = (hunt_skew <= LastEarlyLock);
        skew_d = hunt_skew;
        bad_d = '0;
      end else if (!(all_valid_next && crc_ok)) begin
        // a good frame outside the lock window keeps its phase
        bad_d = (&bad_marked) ? '0 : bad_marked;
        marked_d = 1'b1;
      end
    end else begin
      busy_d = active;
    end

    if (time_i.drop) begin
      busy_d = locked_q;
      tentative_d = 1'b0;
      locked_d = 1'b0;
      lock_new_d = 1'b0;
      bad_d = '0;
      marked_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      tentative_q <= 1'b0;
      locked_q <= 1'b0;
      lock_new_q <= 1'b0;
      idx_q <= '0;
      start_phase_q <= '0;
      bad_q <= '0;
      skew_q <= '0;
      frame_err_q <= 1'b0;
      err_parity_q <= 1'b0;
      drain_q <= 1'b0;
      marked_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
      tentative_q <= tentative_d;
      locked_q <= locked_d;
      lock_new_q <= lock_new_d;
      idx_q <= idx_d;
      start_phase_q <= start_phase_d;
      bad_q <= bad_d;
      skew_q <= skew_d;
      frame_err_q <= frame_err_d;
      err_parity_q <= err_parity_d;
      drain_q <= time_i.drop && locked_q;
      marked_q <= marked_d;
    end
  end

  always_ff @(posedge clk_i) begin
    crc_q <= crc_d;
    side_q <= side_d;
    same_q <= same_d;
    prev_q <= prev_d;
    twin_q <= twin_d;
    all_valid_q <= all_valid_d;
  end

  // enable, clear, mask and error flag
  logic en_q;
  logic clear_q, clear_pend_q, clear_pend_d;
  logic mask_q, mask_d;
  logic mask_new_q, mask_new_d;
  logic flag_q, flag_d;
  logic part_q, part_d;
  logic play_q, play_d;
  logic clear_now;
  logic wipe_q, wipe_late_q;
  logic err_counts;
  logic cleared_q, cleared_d;
  logic keep_part_q, keep_mask_q, keep_flag_q;
  logic clear_lost;
  logic part_now;
  logic status_cleared;
  logic [LaneErrCntW-1:0] err_cnt_q, err_cnt_d;

  assign clear_now  = clear_pend_q || clear_q;

  // an error lands on the flag and mask two cycles after the last word of
  // its frame, so a clear or lock drop also wipes the errors that arrive in
  // the two cycles after it
  assign err_counts = frame_err_q && !wipe_q;

  // a frame error in the cycle of the word-0 read cancels a clear taking
  // effect at that read, which is known a cycle later, so the state before
  // the clear is kept for one cycle and the payload select takes the error
  // straight from the check
  assign clear_lost = cleared_q && frame_err_d;
  assign part_now   = (clear_lost && !play_q) ? keep_part_q : part_q;

  always_comb begin
    mask_d = mask_q;
    mask_new_d = mask_new_q;
    flag_d = flag_q || err_counts;
    clear_pend_d = clear_pend_q || clear_q;
    part_d = part_now;
    play_d = play_q;
    cleared_d = 1'b0;

    // a lane in playback takes part as it did when its words were captured
    if (time_i.rd0) begin
      play_d = play_i;
      part_d = play_i ? play_part_i : en_q && locked_q && !lock_new_q && !(mask_q && !clear_now);
      mask_d = (mask_q || mask_new_q || err_counts) && !clear_now;
      mask_new_d = 1'b0;
      flag_d = (flag_q || err_counts) && !clear_now;
      clear_pend_d = 1'b0;
      cleared_d = clear_now;
    end else if (err_counts) begin
      if (skew_q <= LastEarlyErr) begin
        mask_new_d = 1'b1;
      end else begin
        mask_d = 1'b1;
      end
    end

    if (clear_lost) begin
      mask_d = mask_d || keep_mask_q;
      flag_d = flag_d || keep_flag_q;
    end

    if (time_i.drop) begin
      mask_d = 1'b0;
      mask_new_d = 1'b0;
      flag_d = 1'b0;
    end

    // the clear pulse is used as it comes so that the counts read zero two
    // cycles after the write, as the other counters do
    err_cnt_d = err_cnt_q;
    if (cnt_clear_i) begin
      err_cnt_d = '0;
    end else if (frame_err_q && (err_cnt_q != ErrCntMax)) begin
      err_cnt_d = err_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
      clear_q <= 1'b0;
      clear_pend_q <= 1'b0;
      mask_q <= 1'b0;
      mask_new_q <= 1'b0;
      flag_q <= 1'b0;
      part_q <= 1'b0;
      play_q <= 1'b0;
      err_cnt_q <= '0;
      wipe_q <= 1'b0;
      wipe_late_q <= 1'b0;
      cleared_q <= 1'b0;
      keep_part_q <= 1'b0;
      keep_mask_q <= 1'b0;
      keep_flag_q <= 1'b0;
    end else begin
      en_q <= en_i;
      clear_q <= err_clear_i;
      clear_pend_q <= clear_pend_d;
      mask_q <= mask_d;
      mask_new_q <= mask_new_d;
      flag_q <= flag_d;
      part_q <= part_d;
      play_q <= play_d;
      err_cnt_q <= err_cnt_d;
      wipe_q <= (time_i.rd0 && clear_now) || time_i.drop || wipe_late_q;
      wipe_late_q <= time_i.drop;
      cleared_q <= cleared_d;
      if (time_i.rd0) begin
        keep_part_q <= en_q && locked_q && !lock_new_q && !mask_q;
        keep_mask_q <= mask_q || mask_new_q;
        keep_flag_q <= flag_q;
      end
    end
  end

  // payload of a lane not taking part reads as zero
  payload_t payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q <= '0;
    end else begin
      payload_q <= !part_now ? '0 : play_q ? play_word_i : buf_word[PayloadW-1:0];
    end
  end

  assign payload_o = payload_q;
  assign word_o = buf_word;
  assign part_o = part_now;
  assign err_o = frame_err_q;
  assign err_parity_o = err_parity_q;
  assign locked_o = locked_q;
  // a clear shows in the cycle of its word-0 read
  assign status_cleared = time_i.rd0 && clear_now;
  assign status_o = '{
          skew: skew_q,
          locked: locked_q,
          masked: (mask_q || mask_new_q) && !status_cleared,
          error: flag_q && !status_cleared,
          err_cnt: err_cnt_q
      };

`ifndef SYNTHESIS
  // words at the pins and the timebase, kept long enough to check a read and a lock
  localparam int unsigned PinDepth = LaneBufDepth;
  localparam int unsigned LockDelay = FrameWords + 1;
  localparam int unsigned TimeDepth = LockDelay - 2;

  lane_word_t [PinDepth-1:0] pin_word_q;
  logic [LockDelay-1:0] pin_valid_q;
  logic [TimeDepth-1:0][PhaseW-1:0] hist_phase_q;
  xnum_t [TimeDepth-1:0] hist_xnum_q;
  logic [TimeDepth-1:0] hist_repeated_q;
  logic [TimeDepth-1:0] hist_valid_q;
  logic [1:0][3:0] read_skew_q;
  logic took_q;
  logic played_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_word_q <= '0;
      pin_valid_q <= '0;
      hist_phase_q <= '0;
      hist_xnum_q <= '0;
      hist_repeated_q <= '0;
      hist_valid_q <= '0;
      read_skew_q <= '0;
      took_q <= 1'b0;
      played_q <= 1'b0;
    end else begin
      pin_word_q <= {pin_word_q[PinDepth-2:0], data_i};
      pin_valid_q <= {pin_valid_q[LockDelay-2:0], valid_i};
      hist_phase_q <= {hist_phase_q[TimeDepth-2:0], time_i.phase};
      hist_xnum_q <= {hist_xnum_q[TimeDepth-2:0], time_i.xing[0].tag.xnum};
      hist_repeated_q <= {hist_repeated_q[TimeDepth-2:0], time_i.xing[0].repeated};
      hist_valid_q <= {hist_valid_q[TimeDepth-2:0], time_i.xing[0].valid};
      read_skew_q <= {read_skew_q[0], skew_q};
      took_q <= part_now;
      played_q <= play_q;
    end
  end

  // the ten words ending two cycles back form a frame that passes the lock rules
  // with the skew now held, and no other skew in the window fits it
  function automatic logic frame_passes();
    logic [15:0] crc;
    logic [SideW*FrameWords-1:0] side;
    logic [PhaseW-1:0] phase;
    xnum_t xnum;
    xnum_t sent_xnum;
    logic [4:0] skew;
    logic [4:0] late_skew;
    lane_word_t word;
    crc = CrcInit;
    for (int k = 0; k < FrameWords; k++) begin
      word = pin_word_q[FrameWords-k];
      side[SideW*k+:SideW] = word[PayloadW+:SideW];
      for (int j = 0; j < SideW; j++) begin
        if (SideW * k + j >= SideCrcLsb) begin
          word[PayloadW+j] = 1'b0;
        end
      end
      for (int i = LaneWordW - 1; i >= 0; i--) begin
        crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ word[i]) ? CrcPoly : 16'h0000);
      end
    end
    phase = hist_phase_q[TimeDepth-1];
    xnum = hist_xnum_q[TimeDepth-1];
    sent_xnum = side[SideXnumLsb+:XnumW];
    late_skew = 5'(phase) + 5'(CyclesPerXing);
    skew = (sent_xnum == xnum) ? 5'(phase) : late_skew;
    return (&pin_valid_q[FrameWords:1]) && side[SideStartBit] && hist_valid_q[TimeDepth-1] &&
        (crc == side[SideCrcLsb+:16]) &&
        ((sent_xnum == xnum) || (sent_xnum == xnum - 1'b1 && late_skew <= 5'(MaxSkew))) &&
        !(sent_xnum == xnum && hist_repeated_q[TimeDepth-1] && late_skew <= 5'(MaxSkew)) &&
        (5'(skew_q) == skew);
  endfunction
`endif

  // the buffer returns each word of a lane taking part, in order, at the read of
  // its skew, unless the lane plays back
  `EUL_ASSERT(
      BufferReturnsWords,
      took_q && !played_q |-> payload_o == pin_word_q[4'(PinDepth-1)-read_skew_q[1]][PayloadW-1:0])
  `EUL_ASSERT(LockOnPassingFrame, $rose(locked_o) |-> frame_passes())
  `EUL_ASSERT(ErrCountSaturates, status_o.err_cnt == ($past(cnt_clear_i) ? '0 : $past
              (status_o.err_cnt) + LaneErrCntW'($past(err_o) && $past(status_o.err_cnt)
              != ErrCntMax)))

  `EUL_ASSERT(SkewInRange, locked_q |-> skew_q <= 4'(MaxSkew))
  `EUL_ASSERT(TentativeOnlyInHunt, tentative_q |-> !locked_q && busy_q && idx_q == 4'd1)
  `EUL_ASSERT(LockedFramesRun, locked_q |-> busy_q)
  `EUL_ASSERT(DrainOnlyAfterDrop, drain_q |-> !locked_q && busy_q)
  `EUL_ASSERT(IdxInRange, idx_q <= LastIdx)
  `EUL_ASSERT(ErrorOnlyWhenLocked, frame_err_q |-> $past(locked_q || drain_q))
  `EUL_ASSERT(LockNewOnlyLocked, lock_new_q |-> locked_q && skew_q <= LastEarlyLock)

endmodule
