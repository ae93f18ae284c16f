`include "eul_assert.svh"

module eul_spy
  import eul_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // bank, trigger-enable and resync of a crossing do not concern the buffer
    input  xing_t                   xing_i,
    // verilator lint_on UNUSEDSIGNAL
    input  spy_ctrl_t               ctrl_i,
    output spy_status_t             status_o,
    input  spy_req_t                req_i,
    output tbl_rsp_t                rsp_o,
    input  lane_word_t  [Lanes-1:0] lane_word_i,
    input  logic        [Lanes-1:0] lane_part_i,
    output logic        [Lanes-1:0] play_o,
    output logic        [Lanes-1:0] play_part_o,
    output payload_t    [Lanes-1:0] play_word_o
);

  localparam int unsigned RowBits = Lanes * LaneWordW;
  localparam int unsigned EntryW = $clog2(SpyXings);
  localparam int unsigned LaneIdxW = $clog2(Lanes);
  localparam logic [SpyRowW-1:0] LastRow = SpyRowW'(SpyRows - 1);
  localparam logic [SpyRowW-1:0] RowsPerXing = SpyRowW'(NumRows);

  // the part window has three words of lanes per entry, and the proof builds
  // the unit with fewer lanes than the chip
  if (Lanes > 96 || Lanes < 2) begin : gen_bad_lanes
    $error("eul_spy: the status window holds 2 to 96 lanes");
  end

  if (SpyXings * NumRows > SpyRows) begin : gen_bad_rows
    $error("eul_spy: a run does not fit in the buffer");
  end

  typedef enum logic [1:0] {
    AccIdle,
    AccRead,
    AccData,
    AccAck
  } acc_state_e;

  // crossings seen at their start, with whether the buffer was armed then
  typedef struct packed {
    logic  valid;
    logic  first;
    logic  armed;
    xnum_t xnum;
  } seen_t;

  // clear after reset
  logic clearing_q;
  logic [SpyRowW-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
    end else if (clearing_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == LastRow) begin
        clearing_q <= 1'b0;
      end
    end
  end

  // crossing boundaries: the start of crossing n shows in t_n + 1, and the
  // crossing is decided in t_n + 13, so that the lanes see its playback
  // selects at their word-0 decision in t_n + 14
  logic [1:0] start_q;
  seen_t [1:0] seen_q;
  seen_t newest;
  logic armed_before_q;
  logic decide;
  seen_t cur;

  spy_state_e state_q, state_d;
  logic orbit_q, orbit_d;
  logic missed_q, missed_d;
  logic disarm_q, disarm_d;
  logic [SpyCountW-1:0] taken_q, taken_d;
  logic [EntryW-1:0] entry_q, entry_d;
  logic take;
  logic take_q;
  logic bound_q;
  logic busy;

  assign busy = state_q == SpyArmed || state_q == SpyRunning;

  assign decide = start_q[1] && cur.valid;
  assign cur = seen_q[1];

  always_comb begin
    newest.valid = 1'b1;
    newest.first = xing_i.tag.first;
    newest.armed = state_q == SpyArmed && armed_before_q;
    newest.xnum  = xing_i.tag.xnum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      seen_q <= '0;
      armed_before_q <= 1'b0;
    end else begin
      start_q <= {start_q[0], xing_i.start};
      // a marker counts for the run when it starts two cycles after the ARM
      // write, which is a cycle after the state moves
      armed_before_q <= state_q == SpyArmed;
      if (xing_i.start) begin
        seen_q <= {seen_q[0], newest};
      end
      // a crossing seen under an earlier arming must not begin the orbit
      if (ctrl_i.arm) begin
        seen_q[0].armed <= 1'b0;
        seen_q[1].armed <= 1'b0;
      end
    end
  end

  // control
  logic orbit_begins;

  always_comb begin
    state_d = state_q;
    orbit_d = orbit_q;
    missed_d = missed_q;
    disarm_d = disarm_q || (ctrl_i.disarm && busy);
    taken_d = taken_q;
    entry_d = entry_q;
    take = 1'b0;
    orbit_begins = !orbit_q && cur.armed && cur.first;

    if (ctrl_i.arm) begin
      state_d  = SpyArmed;
      orbit_d  = 1'b0;
      missed_d = 1'b0;
      disarm_d = 1'b0;
      taken_d  = '0;
    end else if (decide) begin
      unique case (state_q)
        SpyArmed: begin
          if (disarm_d) begin
            state_d = SpyIdle;
          end else begin
            if (orbit_begins) begin
              orbit_d = 1'b1;
            end else if (orbit_q && cur.first) begin
              missed_d = 1'b1;
            end
            // a marker crossing is number 0, so a start of 0 begins with the orbit
            take = (orbit_begins || (orbit_q && !missed_q && !cur.first)) &&
                cur.xnum == ctrl_i.start;
          end
        end
        SpyRunning: begin
          if (disarm_d) begin
            state_d = SpyIdle;
          end else if (taken_q == ctrl_i.count) begin
            state_d = SpyDone;
          end else begin
            take = 1'b1;
          end
        end
        default: ;
      endcase

      disarm_d = 1'b0;
      if (take) begin
        state_d = SpyRunning;
        taken_d = taken_q + 1'b1;
        entry_d = EntryW'(taken_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= SpyIdle;
      orbit_q  <= 1'b0;
      missed_q <= 1'b0;
      disarm_q <= 1'b0;
      taken_q  <= '0;
      entry_q  <= '0;
      take_q   <= 1'b0;
      bound_q  <= 1'b0;
    end else begin
      state_q  <= state_d;
      orbit_q  <= orbit_d;
      missed_q <= missed_d;
      disarm_q <= disarm_d;
      taken_q  <= taken_d;
      entry_q  <= entry_d;
      take_q   <= take;
      bound_q  <= decide;
    end
  end

  assign status_o = '{
          state: state_q,
          orbit: orbit_q,
          missed: missed_q,
          clearing: clearing_q,
          taken: taken_q
      };

  // run rows: row k of a taken crossing is read with word k of the lanes in
  // t_n + 14 + k and written back a cycle later, when both words are at hand
  logic read_q;
  logic [SpyRowW-1:0] read_row_q;
  logic write_q;
  logic write_entry_q;
  logic [SpyRowW-1:0] write_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_row_q    <= '0;
      write_q       <= 1'b0;
      write_entry_q <= 1'b0;
      write_row_q   <= '0;
    end else begin
      if (decide) begin
        read_q     <= take;
        read_row_q <= SpyRowW'(taken_q) * RowsPerXing;
      end else begin
        read_row_q <= read_row_q + 1'b1;
      end
      write_q       <= read_q;
      write_entry_q <= take_q;
      write_row_q   <= read_row_q;
    end
  end

  // apb window: the request and its row are copied when the access starts,
  // the row or entry is read a cycle later, and merged and written or
  // answered a cycle after that
  acc_state_e acc_q;
  spy_req_t win_q;
  logic [SpyRowW-1:0] win_row_q;
  logic acc_start;
  logic acc_read;
  logic acc_write;
  logic [LaneIdxW-1:0] acc_lane;
  logic acc_side;
  logic [1:0] acc_part_word;
  logic [EntryW-1:0] acc_entry;
  tbl_rsp_t rsp_q;

  assign acc_start = acc_q == AccIdle && req_i.req && !clearing_q && !read_q && !write_q;
  assign acc_read = acc_q == AccRead;
  assign acc_write = acc_q == AccData && win_q.we;
  assign acc_lane = LaneIdxW'(win_q.word[SpyWordW-1:1]);
  assign acc_side = win_q.word[0];
  assign acc_part_word = win_q.word[1:0];
  assign acc_entry = EntryW'(win_q.word[SpyWordW-1:2]);

  // The copy is kept here although eul_csr registers the request too. The
  // decode and merge then start from flip-flops of this unit, so that the
  // hold buffers that the request ports get cannot reach the setup of the
  // row tiles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q     <= '0;
      win_row_q <= '0;
    end else if (acc_start) begin
      win_q     <= req_i;
      win_row_q <= ctrl_i.row;
    end
  end

  // buffer rows
  lane_word_t [Lanes-1:0] row_rdata;
  lane_word_t [Lanes-1:0] row_wdata;
  logic row_re;
  logic row_we;
  logic [SpyRowW-1:0] row_raddr;
  logic [SpyRowW-1:0] row_waddr;

  assign row_re = read_q || (acc_read && !win_q.part);
  assign row_raddr = read_q ? read_row_q : win_row_q;
  assign row_we = clearing_q || write_q || (acc_write && !win_q.part);
  assign row_waddr = clearing_q ? clear_row_q : write_q ? write_row_q : win_row_q;

  // a row is written whole, so playback lanes write back the words they
  // played, and a window write keeps every lane half but the one it names;
  // the clear keeps nothing and fills with zero
  lane_word_t fill;
  logic [Lanes-1:0] keep_payload;
  logic [Lanes-1:0] keep_side;
  lane_word_t [Lanes-1:0] fresh;

  assign fill = clearing_q ? '0 : {win_q.wdata[SideW-1:0], win_q.wdata};

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      if (write_q) begin
        keep_payload[l] = ctrl_i.mode[l];
        keep_side[l] = ctrl_i.mode[l];
      end else begin
        keep_payload[l] = !clearing_q && !(32'(acc_lane) == l && !acc_side);
        keep_side[l] = !clearing_q && !(32'(acc_lane) == l && acc_side);
      end
      fresh[l] = write_q ? lane_word_i[l] : fill;
      row_wdata[l][PayloadW-1:0] = keep_payload[l] ? row_rdata[l][PayloadW-1:0] :
          fresh[l][PayloadW-1:0];
      row_wdata[l][PayloadW+:SideW] = keep_side[l] ? row_rdata[l][PayloadW+:SideW] :
          fresh[l][PayloadW+:SideW];
    end
  end

  eul_ram_1r1w #(
      .Depth(SpyRows),
      .Width(RowBits)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (row_we),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata),
      .re_i   (row_re),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata)
  );

  // status entries; the entry of the next crossing to take is read every
  // cycle of a run, so that it is ready a cycle after the decision
  logic [Lanes-1:0] part_rdata;
  logic [Lanes-1:0] part_wdata;
  logic [95:0] part_pad;
  // verilator lint_off UNUSEDSIGNAL
  // the window's padding past the last lane
  logic [95:0] part_merged;
  // verilator lint_on UNUSEDSIGNAL
  logic part_re;
  logic part_we;
  logic [EntryW-1:0] part_raddr;
  logic [EntryW-1:0] part_waddr;
  logic run_reads_part;

  assign run_reads_part = busy && 32'(taken_q) < SpyXings;
  assign part_re = run_reads_part || (acc_read && win_q.part);
  assign part_raddr = (acc_read && win_q.part) ? acc_entry : EntryW'(taken_q);
  assign part_we = (clearing_q && 32'(clear_row_q) < SpyXings) || write_entry_q ||
      (acc_write && win_q.part);
  assign part_waddr = clearing_q ? EntryW'(clear_row_q) : write_entry_q ? entry_q : acc_entry;
  assign part_pad = 96'(part_rdata);

  always_comb begin
    part_merged = part_pad;
    if (acc_part_word != 2'd3) begin
      part_merged[32*acc_part_word+:32] = win_q.wdata;
    end
    if (clearing_q) begin
      part_wdata = '0;
    end else if (write_entry_q) begin
      // a playback lane reports the status it played
      part_wdata = lane_part_i;
    end else begin
      part_wdata = part_merged[Lanes-1:0];
    end
  end

  eul_ram_1r1w #(
      .Depth(SpyXings),
      .Width(Lanes)
  ) u_part (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (part_we),
      .waddr_i(part_waddr),
      .wdata_i(part_wdata),
      .re_i   (part_re),
      .raddr_i(part_raddr),
      .rdata_o(part_rdata)
  );

  // window answer
  logic [31:0] acc_rdata;
  lane_word_t acc_word;

  always_comb begin
    acc_word = row_rdata[acc_lane];
    if (win_q.part) begin
      acc_rdata = (acc_part_word == 2'd3) ? '0 : part_pad[32*acc_part_word+:32];
    end else if (acc_side) begin
      acc_rdata = 32'(acc_word[PayloadW+:SideW]);
    end else begin
      acc_rdata = acc_word[PayloadW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= AccIdle;
      rsp_q <= '0;
    end else begin
      rsp_q.ack <= 1'b0;
      unique case (acc_q)
        AccIdle: begin
          if (acc_start) begin
            acc_q <= AccRead;
          end
        end
        AccRead: acc_q <= AccData;
        AccData: begin
          acc_q       <= AccAck;
          rsp_q.ack   <= 1'b1;
          rsp_q.rdata <= win_q.we ? '0 : acc_rdata;
        end
        default: acc_q <= AccIdle;
      endcase
    end
  end

  assign rsp_o = rsp_q;

  // playback selects for the lanes' word-0 decision, and the played words
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      play_o[l] = take_q && ctrl_i.mode[l];
      play_part_o[l] = play_o[l] && part_rdata[l];
      play_word_o[l] = row_rdata[l][PayloadW-1:0];
    end
  end

  `EUL_ASSERT(ArmOnlyWhenStill, ctrl_i.arm |-> !busy && !clearing_q)
  `EUL_ASSERT(NoArmAndDisarm, !(ctrl_i.arm && ctrl_i.disarm))
  `EUL_ASSERT(ControlFixed, busy && $past(busy) |-> $stable(ctrl_i.start) && $stable(ctrl_i.count)
                            && $stable(ctrl_i.mode))
  `EUL_ASSERT(CountInRange, ctrl_i.count >= 1 && 32'(ctrl_i.count) <= SpyXings)
  `EUL_ASSERT(TakenInRange, taken_q <= ctrl_i.count || !busy)
  `EUL_ASSERT(TakeOnlyWhenRunning, take_q |-> state_q == SpyRunning)
  `EUL_ASSERT(RunRowsInOrder, read_q && $past(read_q) && !bound_q |-> read_row_q == $past
                              (read_row_q) + 1'b1)
  `EUL_ASSERT(RunStartsOnBoundary, $rose(read_q) |-> bound_q && take_q)
  `EUL_ASSERT(RunEndsOnBoundary, $fell(read_q) |-> bound_q)
  `EUL_ASSERT(RunRowsInRun, read_q |-> 32'(read_row_q) < NumRows * 32'(ctrl_i.count))
  `EUL_ASSERT(BoundaryEveryTen, bound_q |=> !bound_q [* (CyclesPerXing - 1)] ##1 bound_q)
  `EUL_ASSERT(NoWindowInRun, acc_q != AccIdle |-> !busy && !read_q && !write_q)
  `EUL_ASSERT(NoWindowInClear, req_i.req |-> !clearing_q)
  `EUL_ASSERT(WindowLaneInRange, acc_q != AccIdle && !win_q.part |-> 32'(acc_lane) < Lanes)
  `EUL_ASSERT(WindowEntryInRange, acc_q != AccIdle && win_q.part |-> 32'(acc_entry) < SpyXings)
  `EUL_ASSERT(WindowReqHeld, acc_q != AccIdle |-> req_i.req && $stable(req_i))
  `EUL_ASSERT(WindowCopyHeld, acc_q != AccIdle |-> win_q == req_i && win_row_q == ctrl_i.row)
  `EUL_ASSERT(OneWriterPerCycle, $onehot0({clearing_q, write_q, acc_write}))

  // crossings and window as eul_tcs and eul_csr give them
  `EUL_ASSERT(XingEveryTen, xing_i.start |=> !xing_i.start [* (CyclesPerXing - 1)] ##1 xing_i.start)
  `EUL_ASSERT(WindowReqWhenStill, $rose(req_i.req) |-> $past(!busy && !clearing_q && !ctrl_i.arm))
  `EUL_ASSERT(WindowReqHeldToAck, req_i.req && !rsp_q.ack |=> req_i.req && $stable(req_i))
  `EUL_ASSERT(WindowReqDropsAfterAck, rsp_q.ack |=> !req_i.req)
  `EUL_ASSERT(ControlOutsideWindow, ctrl_i.arm || ctrl_i.disarm |-> !req_i.req)

  // rows of a run
  `EUL_ASSERT(RunRowsOfCrossing,
              take_q |-> read_q && read_row_q == SpyRowW'(taken_q - 1'b1) * RowsPerXing)
  `EUL_ASSERT(RunReadsWholeCrossing, take_q |-> read_q [* NumRows])
  `EUL_ASSERT(RunWritesRowRead, read_q |=> write_q && write_row_q == $past(read_row_q))
  `EUL_ASSERT(RunWritesOnlyRowsRead, write_q |-> $past(read_q))
  `EUL_ASSERT(TakenSteps, take_q |-> taken_q == $past(taken_q) + 1'b1)
  `EUL_ASSERT(TakenHeld, !take_q && !$past(ctrl_i.arm) |-> $stable(taken_q))

  // run state
  `EUL_ASSERT(StateMovesOnBoundary, state_q != $past(state_q) |-> bound_q || $past(ctrl_i.arm))
  `EUL_ASSERT(RunStartsWithTake,
              ($past(state_q)
              == SpyArmed) && state_q == SpyRunning |-> take_q && taken_q == SpyCountW'(1))
  `EUL_ASSERT(RunTakesEveryCrossing, bound_q && ($past(state_q)
                                     == SpyRunning) && state_q == SpyRunning |-> take_q)
  `EUL_ASSERT(RunDoneAtCount, ($past(state_q) != SpyDone) && state_q == SpyDone |-> ($past(state_q)
                              == SpyRunning) && taken_q == $past(ctrl_i.count))
  `EUL_ASSERT(IdleOnlyByDisarm, $past(busy) && state_q == SpyIdle |-> $past
                                (disarm_q || (ctrl_i.disarm && busy)))
  `EUL_ASSERT(DisarmAtBoundary, bound_q && $past(disarm_q || (ctrl_i.disarm && busy))
                                |-> state_q == SpyIdle)
  `EUL_ASSERT(
      DisarmWithinCrossing,
      ctrl_i.disarm && busy && cur.valid |-> ##[1:CyclesPerXing] (bound_q && state_q == SpyIdle))

  // no window access in a run
  `EUL_ASSERT(NoWindowStartInRun, acc_start |-> !busy)
  `EUL_ASSERT(NoWindowAnswerInRun, rsp_q.ack |-> !busy)

endmodule
