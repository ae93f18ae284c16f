`include "eul_assert.svh"

module lnk_lane
  import eul_pkg::*;
  import eul_lnk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       strobe_i,
    input logic       first_i,
    input logic       resync_i,
    input lane_word_t data_i,
    input logic       valid_i,
    input logic       en_i,
    input logic       err_clear_i,
    input logic       cnt_clear_i
);

  localparam int unsigned LockDelay = FrameWords + 1;
  localparam logic [LaneErrCntW-1:0] ErrCntMax = '1;

  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
`ifdef CHECK_LOCK
    // payload bits are 0 in the lock proof, which keeps the crc to the side
    // bits; the crc over payload is compared with the model in simulation
    assume (data_i[PayloadW-1:0] == '0);
`endif
  end

  // crossings as eul_tcs makes them: the first strobe, then every ten cycles,
  // numbered from 0 and from every marker crossing
  logic started_q;
  logic [PhaseW-1:0] phase_q;
  xnum_t xnum_q;
  logic start;
  xnum_t xnum_next;
  logic repeated_q;
  logic repeated_next;
  xing_t xing_q;

  assign start = started_q ? (phase_q == '0) : strobe_i;
  assign xnum_next = (!started_q || first_i) ? '0 : xnum_q + 1'b1;
  assign repeated_next = started_q && (xnum_next == xnum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      phase_q <= '0;
      xnum_q <= '0;
      repeated_q <= 1'b0;
      xing_q <= '0;
    end else begin
      if (start) begin
        started_q <= 1'b1;
        phase_q <= PhaseW'(1);
        xnum_q <= xnum_next;
        repeated_q <= repeated_next;
      end else if (started_q) begin
        phase_q <= (phase_q == PhaseW'(CyclesPerXing - 1)) ? '0 : phase_q + 1'b1;
      end
      xing_q.start <= start;
      if (start) begin
        xing_q.resync <= resync_i;
        xing_q.tag <= '{xnum: xnum_next, first: first_i, bank: 1'b0, trig_en: 1'b0};
      end
    end
  end

  lnk_time_t lane_time;
  payload_t payload;
  logic err;
  logic err_parity;
  logic locked;
  lane_status_t status;

  eul_lnk_time u_time (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .xing_i(xing_q),
      .time_o(lane_time)
  );

  eul_lnk_lane u_lane (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_i      (data_i),
      .valid_i     (valid_i),
      .time_i      (lane_time),
      .en_i        (en_i),
      .err_clear_i (err_clear_i),
      .cnt_clear_i (cnt_clear_i),
      // playback replaces the payload and is checked at the top level
      .play_i      (1'b0),
      .play_part_i (1'b0),
      .play_word_i ('0),
      .payload_o   (payload),
      .word_o      (),
      .part_o      (),
      .err_o       (err),
      .err_parity_o(err_parity),
      .locked_o    (locked),
      .status_o    (status)
  );

  // words at the pins and the crossing of each pin cycle, newest at index 0
  lane_word_t [LaneBufDepth-1:0] pin_word_q;
  logic [LockDelay-1:0] pin_valid_q;
  logic [LockDelay-1:0][PhaseW-1:0] pin_phase_q;
  xnum_t [LockDelay-1:0] pin_xnum_q;
  logic [LockDelay-1:0] pin_repeated_q;
  logic [LockDelay-1:0] pin_started_q;
  logic locked_q;
  logic [LaneErrCntW-1:0] err_cnt_q;
  logic err_q;
  logic cnt_clear_q;
  logic took_q;
  logic [1:0][3:0] read_skew_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_word_q <= '0;
      pin_valid_q <= '0;
      pin_phase_q <= '0;
      pin_xnum_q <= '0;
      pin_repeated_q <= '0;
      pin_started_q <= '0;
      locked_q <= 1'b0;
      err_cnt_q <= '0;
      err_q <= 1'b0;
      cnt_clear_q <= 1'b0;
      took_q <= 1'b0;
      read_skew_q <= '0;
    end else begin
      pin_word_q <= {pin_word_q[LaneBufDepth-2:0], data_i};
      pin_valid_q <= {pin_valid_q[LockDelay-2:0], valid_i};
      pin_phase_q <= {pin_phase_q[LockDelay-2:0], start ? PhaseW'(0) : phase_q};
      pin_xnum_q <= {pin_xnum_q[LockDelay-2:0], start ? xnum_next : xnum_q};
      pin_repeated_q <= {pin_repeated_q[LockDelay-2:0], start ? repeated_next : repeated_q};
      pin_started_q <= {pin_started_q[LockDelay-2:0], started_q || start};
      locked_q <= locked;
      err_cnt_q <= status.err_cnt;
      err_q <= err;
      cnt_clear_q <= cnt_clear_i;
      took_q <= u_lane.part_now;
      read_skew_q <= {read_skew_q[0], status.skew};
    end
  end

  // the crc over the ten words of a frame with its own crc bits taken as 0
  function automatic logic frame_passes();
    logic [15:0] crc;
    logic [SideW*FrameWords-1:0] side;
    logic [4:0] skew;
    logic [4:0] late_skew;
    xnum_t sent_xnum;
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
    sent_xnum = side[SideXnumLsb+:XnumW];
    late_skew = 5'(pin_phase_q[FrameWords]) + 5'(CyclesPerXing);
    skew = (sent_xnum == pin_xnum_q[FrameWords]) ? 5'(pin_phase_q[FrameWords]) : late_skew;
    return (&pin_valid_q[FrameWords:1]) && side[SideStartBit] && pin_started_q[FrameWords] &&
        (crc == side[SideCrcLsb+:16]) &&
        ((sent_xnum == pin_xnum_q[FrameWords]) ||
         (sent_xnum == pin_xnum_q[FrameWords] - 1'b1 && late_skew <= 5'(MaxSkew))) &&
        // a frame that fits both skews because its crossing repeats the
        // number of the one before never locks
        !(pin_repeated_q[FrameWords] && sent_xnum == pin_xnum_q[FrameWords] &&
          late_skew <= 5'(MaxSkew)) &&
        (5'(status.skew) == skew);
  endfunction

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
`ifndef CHECK_COUNTER
      // lane and timebase state that the checks rest on
      assert (u_lane.skew_q <= 4'(MaxSkew));
      assert (u_lane.start_phase_q < 4'(CyclesPerXing));
      assert (u_time.time_q.phase < 4'(CyclesPerXing));
      assert (phase_q < 4'(CyclesPerXing) && (started_q || phase_q == '0));
      assert (u_time.time_q.xing[0].valid == pin_started_q[1]);
      assert (!u_time.time_q.aligned || pin_started_q[1]);
      assert (u_lane.idx_q < 4'(FrameWords));
      assert (!u_lane.tentative_q || (u_lane.busy_q && !u_lane.locked_q && u_lane.idx_q == 4'd1));
      if (u_lane.busy_q && !u_lane.locked_q && !u_lane.drain_q && u_lane.idx_q >= 4'd2) begin
        assert (pin_started_q[u_lane.idx_q] && u_lane.start_phase_q == pin_phase_q[u_lane.idx_q]);
      end
      if (pin_started_q[1]) begin
        assert (u_time.time_q.phase == pin_phase_q[1]);
        assert (u_time.time_q.xing[0].tag.xnum == pin_xnum_q[1]);
        assert (u_time.time_q.xing[0].repeated == pin_repeated_q[1]);
      end
      if ($past(rst_ni)) begin
        assert (u_time.time_q.rbase == u_time.time_q.waddr + 4'(LaneBufDepth + 1 - TLnkRead));
      end
`endif
`ifdef CHECK_BUFFER
      // a lane taking part gets back the word that was at its pins 16 - skew cycles ago
      if (took_q) begin
        assert (payload == pin_word_q[4'(LaneBufDepth-1)-read_skew_q[1]][PayloadW-1:0]);
      end
`endif
`ifdef CHECK_LOCK
      // a lock forms only on the ten words of a passing frame, with its skew
      if (locked && !locked_q) begin
        assert (frame_passes());
      end
`endif
`ifdef CHECK_COUNTER
      // the error count steps by one per frame error and stops at 65535
      if (cnt_clear_q) begin
        assert (status.err_cnt == '0);
      end else if (err_q && err_cnt_q != ErrCntMax) begin
        assert (status.err_cnt == err_cnt_q + 1'b1);
      end else begin
        assert (status.err_cnt == err_cnt_q);
      end
`endif
    end
  end

endmodule
