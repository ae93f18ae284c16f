`include "eul_assert.svh"

module eul_lnk_time
  import eul_pkg::*;
  import eul_lnk_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  xing_t     xing_i,
    output lnk_time_t time_o
);

  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerXing - 1);
  // phase of the cycle two back at the word-0 read and at the lock drop
  localparam logic [PhaseW-1:0] Rd0Phase = PhaseW'(TLnkRead - CyclesPerXing - 2);
  localparam logic [PhaseW-1:0] DropPhase = Rd0Phase - 1'b1;
  // the word written in cycle c arrived in cycle c-1, the word read in
  // cycle c arrived in cycle c-TLnkRead+skew
  localparam logic [BufAddrW-1:0] ReadOffset = BufAddrW'(LaneBufDepth + 1 - TLnkRead);

  lnk_time_t time_d, time_q;
  lnk_xing_t newest;

  always_comb begin
    newest = '{
        valid: 1'b1,
        resync: xing_i.resync,
        parity: ~time_q.xing[0].parity,
        repeated: time_q.xing[0].valid && (xing_i.tag.xnum == time_q.xing[0].tag.xnum),
        tag: xing_i.tag
    };
    time_d = time_q;

    if (xing_i.start) begin
      time_d.phase = '0;
      time_d.xing = {time_q.xing[NumHist-2:0], newest};
      time_d.xnum_m1 = {time_q.xing[0].tag.xnum - 1'b1, xing_i.tag.xnum - 1'b1};
    end else begin
      time_d.phase = (time_q.phase == LastPhase) ? '0 : time_q.phase + 1'b1;
    end

    time_d.rd0  = (time_d.phase == Rd0Phase);
    time_d.drop = (time_d.phase == DropPhase) && time_d.xing[1].valid && time_d.xing[1].resync;

    // alignment ends with the lock drop, a cycle early for the hunt so that
    // a candidate starting in the drop cycle is never confirmed
    if (time_q.drop) begin
      time_d.aligned = 1'b0;
    end else if (xing_i.start && xing_i.tag.first) begin
      time_d.aligned = 1'b1;
    end

    time_d.marker = xing_i.start && xing_i.tag.first;
    time_d.waddr  = time_q.waddr + 1'b1;
    time_d.rbase  = time_d.waddr + ReadOffset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_d;
    end
  end

  assign time_o = time_q;

  `EUL_ASSERT(XingEveryTen, xing_i.start |=> !xing_i.start [* (CyclesPerXing - 1)] ##1 xing_i.start)
  `EUL_ASSERT(PhaseInRange, time_q.phase <= LastPhase)
  `EUL_ASSERT(StartAtPhaseZero, xing_i.start && time_q.xing[0].valid |-> time_q.phase == LastPhase)

endmodule
