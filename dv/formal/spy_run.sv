module spy_run
  import eul_pkg::*;
#(
    parameter int unsigned Lanes = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   strobe_i,
    input xing_t                  xing_i,
    input spy_ctrl_t              ctrl_i,
    input spy_req_t               req_i,
    input lane_word_t [Lanes-1:0] lane_word_i,
    input logic       [Lanes-1:0] lane_part_i
);

  localparam int unsigned PhaseW = $clog2(CyclesPerXing);
  localparam int unsigned SinceW = 4;
  localparam int unsigned AgeW = 4;
  localparam int unsigned EntryW = $clog2(SpyXings);
  // the boundary of a crossing, the read of its word 0, comes 13 cycles
  // after its start reaches the unit (t_n + 1 and t_n + 14)
  localparam int unsigned BoundaryDelay = 13;
  localparam logic [PhaseW-1:0] BoundaryPhase = PhaseW'(BoundaryDelay % CyclesPerXing);
  localparam logic [SinceW-1:0] SinceMax = '1;
  localparam logic [3:0] LastRead = 4'(NumRows - 1);

  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // crossings every ten cycles from the first strobe
  logic started_q;
  logic [PhaseW-1:0] phase_q;
  logic [SinceW-1:0] since_q;
  logic start;
  logic boundary;
  xing_t xing;

  assign start = started_q ? phase_q == '0 : strobe_i;
  assign boundary = since_q >= SinceW'(BoundaryDelay) && phase_q == BoundaryPhase;

  always_comb begin
    xing = xing_i;
    xing.start = start;
  end

  spy_status_t status;
  tbl_rsp_t rsp;
  logic [Lanes-1:0] play;
  logic [Lanes-1:0] play_part;
  payload_t [Lanes-1:0] play_word;
  logic busy;

  assign busy = status.state == SpyArmed || status.state == SpyRunning;

  eul_spy #(
      .Lanes(Lanes)
  ) u_spy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .xing_i     (xing),
      .ctrl_i     (ctrl_i),
      .status_o   (status),
      .req_i      (req_i),
      .rsp_o      (rsp),
      .lane_word_i(lane_word_i),
      .lane_part_i(lane_part_i),
      .play_o     (play),
      .play_part_o(play_part),
      .play_word_o(play_word)
  );

  // control and window as eul_csr gives them
  logic [EntryW-1:0] req_entry;

  assign req_entry = EntryW'(req_i.word[SpyWordW-1:2]);

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assume (!(ctrl_i.arm && ctrl_i.disarm));
      if (ctrl_i.arm) begin
        assume (!busy && !status.clearing);
      end
      if (ctrl_i.arm || ctrl_i.disarm) begin
        assume (!req_i.req);
      end
      assume (ctrl_i.count != '0 && 32'(ctrl_i.count) <= SpyXings);
      if (req_i.req && req_i.part) begin
        assume (32'(req_entry) < SpyXings);
      end
      if ($past(rst_ni)) begin
        if ($past(busy) && busy) begin
          assume (ctrl_i.start == $past(ctrl_i.start) && ctrl_i.count == $past(ctrl_i.count) &&
                  ctrl_i.mode == $past(ctrl_i.mode));
        end
        if (req_i.req && !$past(req_i.req)) begin
          assume ($past(!busy && !status.clearing && !ctrl_i.arm));
        end
        if ($past(req_i.req && !rsp.ack)) begin
          assume (req_i.req && req_i == $past(req_i) && ctrl_i.row == $past(ctrl_i.row));
        end
        if ($past(rsp.ack)) begin
          assume (!req_i.req);
        end
      end else begin
        assume (!req_i.req);
      end
    end
  end

  // reference of the run: rows read from each boundary at which the taken
  // count steps, each written back a cycle later, and counted from the arming
  logic arm_q;
  spy_state_e state_q;
  logic [SpyCountW-1:0] taken_q;
  logic take;
  logic [3:0] reads_left_q;
  logic run_read;
  logic [SpyRowW-1:0] rows_read_q;
  logic write_due_q;
  logic [SpyRowW-1:0] rows_written_q;
  logic entry_due_q;
  logic [EntryW-1:0] entry_q;
  logic boundary_seen_q;
  logic disarm_pend_q;
  logic disarm_timed_q;
  logic [AgeW-1:0] disarm_age_q;

  assign take = status.taken != taken_q && !arm_q;
  assign run_read = take || reads_left_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      phase_q <= '0;
      since_q <= '0;
      arm_q <= 1'b0;
      state_q <= SpyIdle;
      taken_q <= '0;
      reads_left_q <= '0;
      rows_read_q <= '0;
      write_due_q <= 1'b0;
      rows_written_q <= '0;
      entry_due_q <= 1'b0;
      entry_q <= '0;
      boundary_seen_q <= 1'b0;
      disarm_pend_q <= 1'b0;
      disarm_timed_q <= 1'b0;
      disarm_age_q <= '0;
    end else begin
      if (start) begin
        started_q <= 1'b1;
        phase_q   <= PhaseW'(1);
      end else if (started_q) begin
        phase_q <= (phase_q == PhaseW'(CyclesPerXing - 1)) ? '0 : phase_q + 1'b1;
      end
      if (start && !started_q) begin
        since_q <= SinceW'(1);
      end else if (started_q && since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end

      arm_q   <= ctrl_i.arm;
      state_q <= status.state;
      taken_q <= status.taken;

      if (take) begin
        reads_left_q <= LastRead;
      end else if (reads_left_q != '0) begin
        reads_left_q <= reads_left_q - 1'b1;
      end
      if (ctrl_i.arm) begin
        rows_read_q <= '0;
      end else if (run_read) begin
        rows_read_q <= rows_read_q + 1'b1;
      end
      write_due_q <= run_read;
      if (ctrl_i.arm) begin
        rows_written_q <= '0;
      end else if (write_due_q) begin
        rows_written_q <= rows_written_q + 1'b1;
      end
      entry_due_q <= take;
      entry_q <= EntryW'(status.taken - 1'b1);

      boundary_seen_q <= boundary_seen_q || boundary;
      if (ctrl_i.disarm && busy && (!disarm_pend_q || boundary)) begin
        disarm_pend_q  <= 1'b1;
        disarm_timed_q <= boundary_seen_q || boundary;
        disarm_age_q   <= AgeW'(1);
      end else if (boundary) begin
        disarm_pend_q <= 1'b0;
      end else if (disarm_pend_q && disarm_age_q != '1) begin
        disarm_age_q <= disarm_age_q + 1'b1;
      end
    end
  end

  logic [SpyRowW-1:0] raddr;
  logic [SpyRowW-1:0] waddr;
  lane_word_t [Lanes-1:0] wdata;
  lane_word_t [Lanes-1:0] rdata;

  assign raddr = u_spy.u_rows.raddr_i;
  assign waddr = u_spy.u_rows.waddr_i;
  assign wdata = u_spy.u_rows.wdata_i;
  assign rdata = u_spy.u_rows.rdata_o;

  always @(posedge clk_i) begin
    if (!init_q && rst_ni && $past(rst_ni)) begin
      // a taken crossing k reads rows 10k to 10k+9 from its boundary on and
      // writes each back a cycle after its read, so every row of a run is
      // written once and in order
      if (take) begin
        assert (boundary && status.state == SpyRunning && status.taken == taken_q + 1'b1);
        assert (32'(rows_read_q) == NumRows * (32'(status.taken) - 1));
      end
      if (run_read) begin
        assert (u_spy.u_rows.re_i && raddr == rows_read_q);
      end
      assert (rows_read_q == rows_written_q + SpyRowW'(write_due_q));
      if (write_due_q) begin
        assert (u_spy.u_rows.we_i && waddr == rows_written_q);
        for (int l = 0; l < Lanes; l++) begin
          assert (wdata[l] == (ctrl_i.mode[l] ? rdata[l] : lane_word_i[l]));
        end
      end
      if (entry_due_q) begin
        assert (u_spy.u_part.we_i && u_spy.u_part.waddr_i == entry_q &&
                u_spy.u_part.wdata_i == lane_part_i);
      end
      assert (play == (take ? ctrl_i.mode[Lanes-1:0] : '0));

      // a run starts and ends at boundaries and takes the programmed count
      // unless disarmed
      if (arm_q) begin
        assert (status.state == SpyArmed && status.taken == '0 && !status.orbit && !status.missed);
      end
      if (status.state != state_q) begin
        assert (boundary || arm_q);
      end
      if (state_q == SpyArmed && status.state == SpyRunning) begin
        assert (take && status.taken == SpyCountW'(1));
      end
      if (state_q == SpyRunning && status.state == SpyRunning) begin
        assert (take || !boundary);
      end
      if (state_q == SpyRunning && status.state == SpyDone) begin
        assert (status.taken == $past(ctrl_i.count) &&
                32'(rows_read_q) == NumRows * 32'($past(ctrl_i.count)));
      end
      if (state_q != SpyDone && status.state == SpyDone) begin
        assert (state_q == SpyRunning);
      end
      if (state_q != SpyIdle && status.state == SpyIdle) begin
        assert (disarm_pend_q);
      end
      if (busy) begin
        assert (status.taken <= ctrl_i.count);
      end

      // a disarm while armed or running leaves the buffer idle at the first
      // boundary after the pulse, at most ten cycles later once the
      // crossings run
      if (disarm_pend_q) begin
        assert (boundary ? status.state == SpyIdle : busy);
      end
      if (disarm_pend_q && disarm_timed_q) begin
        assert (32'(disarm_age_q) <= CyclesPerXing);
      end

      // the window reaches the buffer only while idle or done, and a
      // request never waits for a row of the run
      if (rsp.ack) begin
        assert (!busy);
      end
      if (req_i.req) begin
        assert (!u_spy.read_q && !u_spy.write_q);
      end
      if (u_spy.u_rows.re_i && !run_read) begin
        assert (!busy && req_i.req && !req_i.part && raddr == ctrl_i.row);
      end
      if (u_spy.u_rows.we_i && !write_due_q && !status.clearing) begin
        assert (!busy && req_i.req && req_i.we && !req_i.part && waddr == ctrl_i.row);
      end
      if (busy) begin
        assert (u_spy.u_part.re_i == (32'(status.taken) < SpyXings));
        assert (!u_spy.u_part.re_i || u_spy.u_part.raddr_i == EntryW'(status.taken));
      end else if (u_spy.u_part.re_i) begin
        assert (req_i.req && req_i.part && u_spy.u_part.raddr_i == req_entry);
      end
      if (u_spy.u_part.we_i && !entry_due_q && !status.clearing) begin
        assert (!busy && req_i.req && req_i.we && req_i.part && u_spy.u_part.waddr_i == req_entry);
      end
    end
  end

  // unit state against the reference, which closes the induction
  always @(posedge clk_i) begin
    if (!init_q && rst_ni && $past(rst_ni)) begin
      assert (started_q == (since_q != '0));
      if (since_q != SinceMax) begin
        assert (32'(phase_q) == 32'(since_q) % CyclesPerXing);
      end
      assert (u_spy.start_q[0] == (since_q != '0 && phase_q == PhaseW'(1)));
      assert (u_spy.start_q[1] == (since_q >= SinceW'(2) && phase_q == PhaseW'(2)));
      assert (u_spy.seen_q[0].valid == started_q);
      assert (u_spy.seen_q[1].valid == (since_q >= SinceW'(CyclesPerXing + 1)));
      assert (u_spy.bound_q == boundary);
      assert (boundary_seen_q == (since_q > SinceW'(BoundaryDelay)));

      assert (u_spy.take_q == take);
      assert (u_spy.read_q == run_read);
      assert (!run_read || u_spy.read_row_q == rows_read_q);
      assert (u_spy.write_q == write_due_q);
      assert (!write_due_q || u_spy.write_row_q == rows_written_q);
      assert (u_spy.write_entry_q == entry_due_q);
      assert (!entry_due_q || u_spy.entry_q == entry_q);
      assert (reads_left_q <= LastRead);
      if (reads_left_q != '0) begin
        assert (32'(phase_q) + 32'(reads_left_q) == BoundaryDelay ||
                32'(phase_q) + 32'(reads_left_q) == BoundaryDelay - CyclesPerXing);
      end
      assert (32'(rows_read_q) + (take ? NumRows : 32'(reads_left_q)) ==
              NumRows * 32'(status.taken));
      assert (32'(status.taken) <= SpyXings);
      if (status.state == SpyArmed) begin
        assert (status.taken == '0 && reads_left_q == '0);
      end
      if (status.state == SpyRunning) begin
        assert (status.taken != '0);
      end
      if (!busy) begin
        assert (reads_left_q == '0 && !take);
      end
      assert (u_spy.disarm_q == (disarm_pend_q && !boundary));
      if (disarm_pend_q && disarm_timed_q) begin
        assert (32'(disarm_age_q) + (32'(BoundaryPhase) + CyclesPerXing - 32'(phase_q)) %
                CyclesPerXing <= CyclesPerXing);
        assert (boundary_seen_q);
      end

      if (status.clearing) begin
        assert (status.state == SpyIdle && status.taken == '0 && !u_spy.read_q && !u_spy.write_q &&
                !u_spy.take_q && !u_spy.write_entry_q && u_spy.acc_q == '0 && !arm_q &&
                !disarm_pend_q && !u_spy.disarm_q && rows_read_q == '0 && rows_written_q == '0);
      end
      assert (rsp.ack == (u_spy.acc_q == 2'd3));
      if (req_i.req) begin
        assert (!busy && !status.clearing && !ctrl_i.arm);
      end
      if (u_spy.acc_q != '0) begin
        assert (req_i.req && !u_spy.read_q && !u_spy.write_q);
        assert (u_spy.win_q == req_i && u_spy.win_row_q == ctrl_i.row);
      end
    end
  end

endmodule
