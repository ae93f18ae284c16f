`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_lnk
  import eul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  logic [NumLanes-1:0] crc_err;
  logic [NumLanes-1:0] slip_err;
  logic [NumLanes-1:0] start_err;
  logic [NumLanes-1:0] valid_err;
  logic [NumLanes-1:0] all_marked;

  // the start flag and crossing number are checked in word 3, so they are
  // kept here until the frame ends and its error is decided
  for (genvar l = 0; l < NumLanes; l++) begin : gen_kind
    logic checked;
    logic start_bad_q;
    logic slip_q;

    assign checked = (gen_lane[l].gen_built.u_lane.locked_q || gen_lane[l].gen_built.u_lane.drain_q) &&
        gen_lane[l].gen_built.u_lane.last;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_bad_q <= 1'b0;
        slip_q <= 1'b0;
      end else if (gen_lane[l].gen_built.u_lane.xnum_word) begin
        start_bad_q <= !gen_lane[l].gen_built.u_lane.side_head[SideStartBit];
        slip_q <= gen_lane[l].gen_built.u_lane.frame_xnum != gen_lane[l].gen_built.u_lane.expect_xnum;
      end
    end

    assign crc_err[l] = checked && !gen_lane[l].gen_built.u_lane.crc_ok;
    assign slip_err[l] = checked && slip_q;
    assign start_err[l] = checked && start_bad_q;
    assign valid_err[l] = checked && !gen_lane[l].gen_built.u_lane.all_valid_next;

    // a failed candidate that marks the last free phase
    assign all_marked[l] = !gen_lane[l].gen_built.u_lane.locked_q && !gen_lane[l].gen_built.u_lane.drain_q &&
        gen_lane[l].gen_built.u_lane.last && !gen_lane[l].gen_built.u_lane.hunt_pass &&
        !(gen_lane[l].gen_built.u_lane.all_valid_next && gen_lane[l].gen_built.u_lane.crc_ok) &&
        (&gen_lane[l].gen_built.u_lane.bad_marked) && !gen_lane[l].gen_built.u_lane.time_i.drop;
  end

  // error kinds by lane type
  `EUL_COVER(CalCrcError, |crc_err[NumCalLanes-1:0])
  `EUL_COVER(CalSlipError, |slip_err[NumCalLanes-1:0])
  `EUL_COVER(CalStartError, |start_err[NumCalLanes-1:0])
  `EUL_COVER(CalValidError, |valid_err[NumCalLanes-1:0])
  `EUL_COVER(TrkCrcError, |crc_err[TrkLane0+:NumTrkLanes])
  `EUL_COVER(TrkSlipError, |slip_err[TrkLane0+:NumTrkLanes])
  `EUL_COVER(TrkStartError, |start_err[TrkLane0+:NumTrkLanes])
  `EUL_COVER(TrkValidError, |valid_err[TrkLane0+:NumTrkLanes])
  `EUL_COVER(MuoCrcError, |crc_err[MuoLane0+:NumMuoLanes])
  `EUL_COVER(MuoSlipError, |slip_err[MuoLane0+:NumMuoLanes])
  `EUL_COVER(MuoStartError, |start_err[MuoLane0+:NumMuoLanes])
  `EUL_COVER(MuoValidError, |valid_err[MuoLane0+:NumMuoLanes])

  // bad-phase marks
  `EUL_COVER(AllPhasesMarked, |all_marked)

endmodule

bind eul_lnk eul_cover_lnk u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
