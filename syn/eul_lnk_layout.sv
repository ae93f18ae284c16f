`include "eul_assert.svh"

module eul_lnk_layout
  import eul_pkg::*;
#(
    parameter int unsigned NumBuiltLanes = 16,
    // The package row and error types hold every lane. These hold the built
    // lanes in the same bit order, so at NumLanes they are lnk_row_t and
    // lane_err_t bit for bit.
    localparam type built_row_t = struct packed {
      row_hdr_t hdr;
      payload_t [NumBuiltLanes-1:0] lane;
    },
    localparam type built_err_t = struct packed {
      logic valid;
      tag_t tag;
      logic [NumBuiltLanes-1:0] err;
    }
) (
    input  logic                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // the latency assertions of eul_lnk keep a history that sees the reset as data
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  lane_word_t   [NumBuiltLanes-1:0] lane_data_i,
    input  logic         [NumBuiltLanes-1:0] lane_valid_i,
    input  xing_t                            xing_i,
    input  logic         [NumBuiltLanes-1:0] lane_en_i,
    input  logic         [NumBuiltLanes-1:0] lane_err_clr_i,
    input  logic                             cnt_clear_i,
    input  logic         [NumBuiltLanes-1:0] play_i,
    input  logic         [NumBuiltLanes-1:0] play_part_i,
    input  payload_t     [NumBuiltLanes-1:0] play_word_i,
    output built_row_t                       row_o,
    output lane_word_t   [NumBuiltLanes-1:0] lane_word_o,
    output logic         [NumBuiltLanes-1:0] lane_part_o,
    output built_err_t                       lane_err_o,
    output logic                             ready_o,
    output lane_status_t [NumBuiltLanes-1:0] lane_status_o
);

  if (NumBuiltLanes < 1 || NumBuiltLanes > NumLanes) begin : gen_bad_lanes
    $error("eul_lnk_layout: NumBuiltLanes outside 1 to NumLanes");
  end

  lane_word_t [NumLanes-1:0] lane_data;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_en;
  logic [NumLanes-1:0] lane_err_clr;
  logic [NumLanes-1:0] play;
  logic [NumLanes-1:0] play_part;
  payload_t [NumLanes-1:0] play_word;
  lnk_row_t row;
  payload_t [NumLanes-1:0] row_lane;
  lane_word_t [NumLanes-1:0] lane_word;
  logic [NumLanes-1:0] lane_part;
  lane_err_t lane_err;
  lane_status_t [NumLanes-1:0] lane_status;

  // A lane not built is tied off as disabled and idle. Its enable is low so
  // that its term in the link-ready AND is one and ready follows the built
  // lanes alone. Its other inputs are zero, and eul_lnk does not read them.
  for (genvar l = 0; l < NumLanes; l++) begin : gen_lane
    if (l < NumBuiltLanes) begin : gen_built
      assign lane_data[l]     = lane_data_i[l];
      assign lane_valid[l]    = lane_valid_i[l];
      assign lane_en[l]       = lane_en_i[l];
      assign lane_err_clr[l]  = lane_err_clr_i[l];
      assign play[l]          = play_i[l];
      assign play_part[l]     = play_part_i[l];
      assign play_word[l]     = play_word_i[l];
      assign lane_word_o[l]   = lane_word[l];
      assign lane_part_o[l]   = lane_part[l];
      assign lane_status_o[l] = lane_status[l];
    end else begin : gen_unbuilt
      assign lane_data[l]    = '0;
      assign lane_valid[l]   = 1'b0;
      assign lane_en[l]      = 1'b0;
      assign lane_err_clr[l] = 1'b0;
      assign play[l]         = 1'b0;
      assign play_part[l]    = 1'b0;
      assign play_word[l]    = '0;
    end
  end

  eul_lnk #(
      .NumBuiltLanes(NumBuiltLanes)
  ) u_lnk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_data_i   (lane_data),
      .lane_valid_i  (lane_valid),
      .xing_i        (xing_i),
      .lane_en_i     (lane_en),
      .lane_err_clr_i(lane_err_clr),
      .cnt_clear_i   (cnt_clear_i),
      .play_i        (play),
      .play_part_i   (play_part),
      .play_word_i   (play_word),
      .row_o         (row),
      .lane_word_o   (lane_word),
      .lane_part_o   (lane_part),
      .lane_err_o    (lane_err),
      .ready_o       (ready_o),
      .lane_status_o (lane_status)
  );

  // row and errors of the built lanes
  assign row_lane = {row.muo, row.trk, row.cal};
  assign row_o.hdr = row.hdr;
  assign row_o.lane = row_lane[NumBuiltLanes-1:0];
  assign lane_err_o.valid = lane_err.valid;
  assign lane_err_o.tag = lane_err.tag;
  assign lane_err_o.err = lane_err.err[NumBuiltLanes-1:0];

  // outputs left off the die
  if (NumBuiltLanes < NumLanes) begin : gen_idle
    `EUL_ASSERT(UnbuiltIdle,
                row_lane[NumLanes-1:NumBuiltLanes] == '0
                             && lane_word[NumLanes-1:NumBuiltLanes] == '0
                             && lane_part[NumLanes-1:NumBuiltLanes] == '0
                             && lane_err.err[NumLanes-1:NumBuiltLanes] == '0
                             && lane_status[NumLanes-1:NumBuiltLanes] == '0)
  end

endmodule
