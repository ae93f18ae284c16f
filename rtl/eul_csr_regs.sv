`include "eul_assert.svh"

// the global registers and lane words of page 0: decode, refusals and read word, the
// lane enables, spy and playback registers and sticky events, and the control pulses
module eul_csr_regs
  import eul_pkg::*;
  import eul_csr_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic         [ApbAddrW-1:2] paddr_i,
    input  logic                        pwrite_i,
    input  logic         [ApbDataW-1:0] pwdata_i,
    input  logic         [ApbDataW-1:0] wmask_i,
    // a write to the addressed register completes
    input  logic                        write_i,
    // the addressed register exists, takes writes, or refuses this access
    output logic                        mapped_o,
    output logic                        writable_o,
    output logic                        refused_o,
    output logic         [ApbDataW-1:0] rdata_o,
    input  logic                        swap_pend_i,
    output logic                        swap_write_o,
    input  logic                        tables_ready_i,
    input  logic                        rate_ready_i,
    input  logic                        lnk_ready_i,
    input  logic                        derand_busy_i,
    input  logic         [         3:0] records_i,
    input  tcs_status_t                 tcs_status_i,
    input  lane_status_t [NumLanes-1:0] lane_status_i,
    input  spy_status_t                 spy_status_i,
    output logic                        spy_busy_o,
    output spy_ctrl_t                   spy_ctrl_o,
    output ctrl_t                       ctrl_o,
    output logic                        err_cnt_clear_o,
    output logic         [NumLanes-1:0] lane_en_o,
    output logic         [NumLanes-1:0] lane_err_clr_o
);

  localparam int unsigned LanePadW = NumLaneWords * 32;
  localparam int unsigned StatIndexW = $clog2(NumLanes);

  // words of lane bits, 32 lanes a word, the two that are written first
  localparam int unsigned LaneEn = 0;
  localparam int unsigned SpyMode = 1;
  localparam int unsigned LaneLock = 2;
  localparam int unsigned LaneErr = 3;
  localparam int unsigned LaneMask = 4;
  localparam logic [4:0][11:0] LaneAddr = {
    AddrLaneMask, AddrLaneErr, AddrLaneLock, AddrSpyMode, AddrLaneEn
  };
  localparam logic [1:0][NumLanes-1:0] LanesReset = {{NumLanes{1'b0}}, {NumLanes{1'b1}}};

  // PS_CLEAR acts on crossings whose L1A comes 14 cycles or more after the write. The
  // prescale step of eul_gdl registers three edges before its result at TAlgo, so the
  // accumulators must clear at edge c + 13 - (L1aLatency - TAlgo + 3) for a write in
  // cycle c. ctrl_o and the register at the prescalers take two of those edges.
  localparam int PsClearL1a = 14;
  localparam int PsScaleLead = 3;
  localparam int PsClearDelay = PsClearL1a - 1 - (int'(L1aLatency) - int'(TAlgo) + PsScaleLead) - 2;

  // a frame error reaches the lane counters two cycles after it is taken, so the
  // counter clear is held for two more cycles to drop the errors taken before it
  localparam int unsigned LaneClearHold = 2;

  xnum_t spy_start_q;
  logic [SpyCountW-1:0] spy_count_q;
  logic [SpyRowW-1:0] spy_row_q;
  logic spy_arm_q;
  logic spy_disarm_q;
  logic [1:0][NumLanes-1:0] lanes_q;
  logic [2:0] events_q;

  logic unused_applied;
  assign unused_applied = tcs_status_i.swap_applied;

  // eul_spy leaves idle or done one cycle after the arm pulse, and the buffer counts as
  // armed from the pulse on, so the pulse itself makes the buffer busy
  assign spy_busy_o = spy_arm_q || spy_status_i.state == SpyArmed ||
      spy_status_i.state == SpyRunning;

  // address decode
  logic in_global;
  logic [11:0] offset;
  logic [9:0] stat_word;

  assign in_global = paddr_i[15:12] == PageGlobal;
  assign offset = {paddr_i[11:2], 2'b00};
  assign stat_word = paddr_i[11:2] - 10'(AddrLaneStat / 4);

  logic is_id;
  logic is_ctrl;
  logic is_status;
  logic is_events;
  logic is_xing;
  logic is_orbit;
  logic is_event_cnt;
  logic is_dead_cnt;
  logic [4:0][NumLaneWords-1:0] is_lane;
  logic is_lane_stat;
  logic is_spy_ctrl;
  logic is_spy_status;
  logic is_spy_start;
  logic is_spy_count;
  logic is_spy_row;
  logic spy_arm_set;
  logic spy_disarm_set;
  logic [SpyCountW-1:0] spy_count_next;
  logic spy_count_bad;
  logic spy_locked;

  always_comb begin
    is_id = in_global && offset == AddrId;
    is_ctrl = in_global && offset == AddrCtrl;
    is_status = in_global && offset == AddrStatus;
    is_events = in_global && offset == AddrEvents;
    is_xing = in_global && offset == AddrXing;
    is_orbit = in_global && offset == AddrOrbit;
    is_event_cnt = in_global && offset == AddrEventCnt;
    is_dead_cnt = in_global && offset == AddrDeadCnt;
    for (int k = 0; k < 5; k++) begin
      for (int i = 0; i < NumLaneWords; i++) begin
        is_lane[k][i] = in_global && offset == LaneAddr[k] + 12'(4 * i);
      end
    end
    is_lane_stat = in_global && offset >= AddrLaneStat && stat_word < 10'(NumLanes);
    is_spy_ctrl = in_global && offset == AddrSpyCtrl;
    is_spy_status = in_global && offset == AddrSpyStatus;
    is_spy_start = in_global && offset == AddrSpyStart;
    is_spy_count = in_global && offset == AddrSpyCount;
    is_spy_row = in_global && offset == AddrSpyRow;

    // spy and playback refusals
    spy_arm_set = wmask_i[0] && pwdata_i[0];
    spy_disarm_set = wmask_i[0] && pwdata_i[1];
    spy_count_next = wmask_i[0] ? pwdata_i[SpyCountW-1:0] : spy_count_q;
    spy_count_bad = spy_count_next == '0 || 32'(spy_count_next) > SpyXings;
    spy_locked = spy_busy_o && pwrite_i && (is_spy_start || is_spy_count ||
        |is_lane[SpyMode] || is_spy_row || (is_spy_ctrl && spy_arm_set));
    refused_o = spy_locked ||
        (is_spy_ctrl && pwrite_i && spy_arm_set && (spy_disarm_set || spy_status_i.clearing)) ||
        (is_spy_count && pwrite_i && spy_count_bad);

    writable_o = is_ctrl || is_events || |is_lane[LaneEn] || |is_lane[LaneErr] || is_spy_ctrl ||
        is_spy_start || is_spy_count || |is_lane[SpyMode] || is_spy_row;
    mapped_o = writable_o || is_id || is_status || is_xing || is_orbit || is_event_cnt ||
        is_dead_cnt || |is_lane || is_lane_stat || is_spy_status;
  end

  // read word
  logic [4:0][LanePadW-1:0] lane_pad;
  logic [31:0] status_word;
  logic [31:0] spy_status_word;
  logic [31:0] lane_stat_word;
  lane_status_t [2**StatIndexW-1:0] stat_pad;
  lane_status_t stat_lane;

  assign stat_pad  = (2 ** StatIndexW * $bits(lane_status_t))'(lane_status_i);
  assign stat_lane = stat_pad[stat_word[StatIndexW-1:0]];

  always_comb begin
    lane_pad = '0;
    lane_pad[LaneEn] = LanePadW'(lanes_q[LaneEn]);
    lane_pad[SpyMode] = LanePadW'(lanes_q[SpyMode]);
    for (int l = 0; l < NumLanes; l++) begin
      lane_pad[LaneLock][l] = lane_status_i[l].locked;
      lane_pad[LaneErr][l]  = lane_status_i[l].error;
      lane_pad[LaneMask][l] = lane_status_i[l].masked;
    end

    status_word = '0;
    status_word[0] = tcs_status_i.active_bank;
    status_word[1] = swap_pend_i;
    status_word[2] = !(tables_ready_i && rate_ready_i);
    status_word[3] = tcs_status_i.trig_en;
    status_word[4] = lnk_ready_i;
    status_word[5] = derand_busy_i;
    status_word[11:8] = records_i;

    lane_stat_word = '0;
    lane_stat_word[3:0] = stat_lane.skew;
    lane_stat_word[4] = stat_lane.locked;
    lane_stat_word[5] = stat_lane.masked;
    lane_stat_word[6] = stat_lane.error;
    lane_stat_word[31:16] = stat_lane.err_cnt;

    // an ARM write shows as armed from the pulse on, before eul_spy has moved
    spy_status_word = '0;
    if (spy_arm_q) begin
      spy_status_word[1:0] = SpyArmed;
    end else begin
      spy_status_word[1:0] = spy_status_i.state;
      spy_status_word[2] = spy_status_i.orbit;
      spy_status_word[3] = spy_status_i.missed;
      spy_status_word[11:8] = spy_status_i.taken;
    end
    spy_status_word[4] = spy_status_i.clearing;

    // one-hot selects, so the read mux is a flat and-or
    rdata_o = ({32{is_id}} & IdValue) | ({32{is_status}} & status_word) |
        ({32{is_events}} & 32'(events_q)) | ({32{is_xing}} & 32'(tcs_status_i.xnum)) |
        ({32{is_orbit}} & tcs_status_i.orbit) | ({32{is_event_cnt}} & tcs_status_i.event_cnt) |
        ({32{is_dead_cnt}} & tcs_status_i.dead_cnt) | ({32{is_lane_stat}} & lane_stat_word) |
        ({32{is_spy_status}} & spy_status_word) | ({32{is_spy_start}} & 32'(spy_start_q)) |
        ({32{is_spy_count}} & 32'(spy_count_q)) | ({32{is_spy_row}} & 32'(spy_row_q));
    for (int k = 0; k < 5; k++) begin
      for (int i = 0; i < NumLaneWords; i++) begin
        rdata_o |= {32{is_lane[k][i]}} & lane_pad[k][32*i+:32];
      end
    end
  end

  // control pulses
  logic ps_clear_write;
  logic cnt_clear_write;
  logic ps_clear_late;
  logic [LaneClearHold-1:0] lane_clear_q;

  assign swap_write_o = write_i && is_ctrl && wmask_i[0] && pwdata_i[0] && !swap_pend_i;
  assign ps_clear_write = write_i && is_ctrl && wmask_i[0] && pwdata_i[1];
  assign cnt_clear_write = write_i && is_ctrl && wmask_i[0] && pwdata_i[2];

  if (PsClearDelay < 0) begin : g_ps_clear_check
    $error("PS_CLEAR would have to reach the prescalers before the write");
  end else if (PsClearDelay == 0) begin : g_ps_clear_now
    assign ps_clear_late = ps_clear_write;
  end else begin : g_ps_clear_line
    logic [PsClearDelay-1:0] line_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q <= '0;
      end else begin
        line_q <= PsClearDelay'({line_q, ps_clear_write});
      end
    end

    assign ps_clear_late = line_q[PsClearDelay-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_o          <= '0;
      lane_clear_q    <= '0;
      err_cnt_clear_o <= 1'b0;
      lane_err_clr_o  <= '0;
      spy_arm_q       <= 1'b0;
      spy_disarm_q    <= 1'b0;
    end else begin
      spy_arm_q        <= write_i && is_spy_ctrl && spy_arm_set;
      spy_disarm_q     <= write_i && is_spy_ctrl && spy_disarm_set;
      ctrl_o.swap_req  <= swap_write_o;
      ctrl_o.ps_clear  <= ps_clear_late;
      ctrl_o.cnt_clear <= cnt_clear_write;
      lane_clear_q     <= LaneClearHold'({lane_clear_q, cnt_clear_write});
      err_cnt_clear_o  <= cnt_clear_write || (|lane_clear_q);
      for (int l = 0; l < NumLanes; l++) begin
        lane_err_clr_o[l] <= write_i && is_lane[LaneErr][l/32] && wmask_i[l%32] && pwdata_i[l%32];
      end
    end
  end

  // registers: LANE_EN and SPY_MODE share one lane-word write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q     <= LanesReset;
      spy_start_q <= '0;
      spy_count_q <= SpyCountReset;
      spy_row_q   <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        for (int l = 0; l < NumLanes; l++) begin
          if (write_i && is_lane[k][l/32] && wmask_i[l%32]) begin
            lanes_q[k][l] <= pwdata_i[l%32];
          end
        end
      end
      for (int b = 0; b < XnumW; b++) begin
        if (write_i && is_spy_start && wmask_i[b]) begin
          spy_start_q[b] <= pwdata_i[b];
        end
      end
      if (write_i && is_spy_count) begin
        spy_count_q <= spy_count_next;
      end
      for (int b = 0; b < SpyRowW; b++) begin
        if (write_i && is_spy_row && wmask_i[b]) begin
          spy_row_q[b] <= pwdata_i[b];
        end
      end
    end
  end

  assign lane_en_o = lanes_q[LaneEn];

  always_comb begin
    spy_ctrl_o.arm    = spy_arm_q;
    spy_ctrl_o.disarm = spy_disarm_q;
    spy_ctrl_o.start  = spy_start_q;
    spy_ctrl_o.count  = spy_count_q;
    spy_ctrl_o.mode   = lanes_q[SpyMode];
    spy_ctrl_o.row    = spy_row_q;
  end

  // sticky events, a new event wins over its clear
  logic [2:0] events_set;
  logic [2:0] events_clr;

  assign events_set = {
    tcs_status_i.strobe_error, tcs_status_i.resync_off_strobe, tcs_status_i.marker_off_strobe
  };
  assign events_clr = (write_i && is_events) ? (pwdata_i[2:0] & wmask_i[2:0]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= (events_q & ~events_clr) | events_set;
    end
  end

  `EUL_ASSERT(
      SpyArmPulse,
      spy_arm_q || spy_disarm_q |-> spy_arm_q != spy_disarm_q ##1 !spy_arm_q && !spy_disarm_q)
  `EUL_ASSERT(SpyCountInRange, spy_ctrl_o.count != '0 && 32'(spy_ctrl_o.count) <= SpyXings)

  // clear timing
  `EUL_SINCE_RESET(settled_q, 8)
  `EUL_ASSERT(PsClearDelayed, settled_q > 8'(PsClearDelay + 1) |-> ctrl_o.ps_clear == $past
                              (ps_clear_write, PsClearDelay + 1))
  `EUL_ASSERT(LaneClearHeld,
              ctrl_o.cnt_clear |-> err_cnt_clear_o ##1 err_cnt_clear_o ##1 err_cnt_clear_o)

endmodule
