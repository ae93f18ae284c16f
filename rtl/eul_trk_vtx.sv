`include "eul_assert.svh"

module eul_trk_vtx
  import eul_pkg::*;
#(
    parameter  int unsigned Slots = 4,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // only the header and the track lanes of the row are used here
    input  lnk_row_t             lnk_row_i,
    // only the vertex settings are used here
    input  trk_cfg_t [      1:0] cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [SlotW-1:0] row_slot_i,
    input  logic                 rd_i,
    input  logic     [SlotW-1:0] rd_slot_i,
    input  tag_t                 rd_tag_i,
    output vtx_t                 vtx_o
);

  localparam int unsigned ZSumW = TrkPtW + $clog2(NumTracks);

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [ZBinW-1:0] zbin_t;
  typedef logic [ZSumW-1:0] zsum_t;

  typedef struct packed {
    zsum_t sum;
    zbin_t bin;
  } peak_t;

  if (NumZBins != 32) begin : g_zbin_check
    $error("vertex search is built for 32 z bins");
  end

  // the lower bin wins a tie
  function automatic peak_t peak_max(peak_t lower, peak_t upper);
    return (upper.sum > lower.sum) ? upper : lower;
  endfunction

  function automatic peak_t peak_of_four(peak_t [3:0] peak);
    return peak_max(peak_max(peak[0], peak[1]), peak_max(peak[2], peak[3]));
  endfunction

  // histogram inputs, one row of the arriving crossing
  logic zrow_first_q;
  logic zrow_last_q;
  slot_t zrow_slot_q;
  zbin_t [NumTrkLanes-1:0] zrow_bin_q;
  logic [NumTrkLanes-1:0][TrkPtW-1:0] zrow_weight_q;
  logic [TrkPtW-1:0] row_pt_max;
  logic [TrkQualW-1:0] row_qmin;
  // verilator lint_off UNUSEDSIGNAL
  // the vertex needs neither the charge nor eta and phi
  track_t [NumTrkLanes-1:0] row_trk;
  // verilator lint_on UNUSEDSIGNAL

  assign row_trk = lnk_row_i.trk;
  assign row_pt_max = cfg_i[lnk_row_i.hdr.tag.bank].vtx_pt_max;
  assign row_qmin = cfg_i[lnk_row_i.hdr.tag.bank].vtx_qmin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zrow_first_q <= 1'b0;
      zrow_last_q  <= 1'b0;
    end else begin
      zrow_first_q <= lnk_row_i.hdr.valid && lnk_row_i.hdr.row == row_t'(0);
      zrow_last_q  <= lnk_row_i.hdr.valid && lnk_row_i.hdr.row == row_t'(FrameWords - 1);
    end
  end

  // an idle row weighs nothing, so the window sums need no enable
  always_ff @(posedge clk_i) begin
    zrow_slot_q <= row_slot_i;
    for (int i = 0; i < NumTrkLanes; i++) begin
      logic [TrkPtW-1:0] pt;
      pt = code_to_et(row_trk[i].pt_code);
      zrow_bin_q[i] <= z_bin(row_trk[i].z0);
      if (lnk_row_i.hdr.valid && row_trk[i].valid && row_trk[i].quality >= row_qmin) begin
        zrow_weight_q[i] <= (pt > row_pt_max) ? row_pt_max : pt;
      end else begin
        zrow_weight_q[i] <= '0;
      end
    end
  end

  // Window sums over bins m-1, m and m+1. Each pair of lanes is added once and
  // the pair sum or one of its weights is selected per window, which halves the
  // adder behind every window.
  zsum_t [NumZBins-1:0] zwin_q;
  zsum_t [NumZBins-1:0] zrow_sum;
  logic zwin_done_q;
  slot_t zwin_slot_q;

  logic [NumTrkLanes/2-1:0][TrkPtW:0] zpair_sum;

  always_comb begin
    for (int p = 0; p < NumTrkLanes / 2; p++) begin
      zpair_sum[p] = {1'b0, zrow_weight_q[2*p]} + {1'b0, zrow_weight_q[2*p+1]};
    end
    for (int m = 0; m < NumZBins; m++) begin
      zrow_sum[m] = '0;
      for (int p = 0; p < NumTrkLanes / 2; p++) begin
        logic [1:0] near;
        logic [TrkPtW:0] term;
        for (int k = 0; k < 2; k++) begin
          near[k] = {1'b0, zrow_bin_q[2*p+k]} + 6'd1 >= 6'(m) &&
              {1'b0, zrow_bin_q[2*p+k]} <= 6'(m + 1);
        end
        case (near)
          2'b01:   term = {1'b0, zrow_weight_q[2*p]};
          2'b10:   term = {1'b0, zrow_weight_q[2*p+1]};
          2'b11:   term = zpair_sum[p];
          default: term = '0;
        endcase
        zrow_sum[m] += zsum_t'(term);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < NumZBins; m++) begin
      zwin_q[m] <= (zrow_first_q ? '0 : zwin_q[m]) + zrow_sum[m];
    end
    zwin_slot_q <= zrow_slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zwin_done_q <= 1'b0;
    end else begin
      zwin_done_q <= zrow_last_q;
    end
  end

  // Largest window sum, four windows per stage. Each stage carries the whole
  // bin number, and synthesis drops the register bits that are constant.
  peak_t [NumZBins-1:0] zwin_peak;
  peak_t [7:0] peak1_q;
  peak_t [1:0] peak2_q;
  logic peak1_valid_q;
  logic peak2_valid_q;
  slot_t peak1_slot_q;
  slot_t peak2_slot_q;

  always_comb begin
    for (int m = 0; m < NumZBins; m++) begin
      zwin_peak[m] = '{sum: zwin_q[m], bin: zbin_t'(m)};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < 8; g++) begin
      peak1_q[g] <= peak_of_four(zwin_peak[4*g+:4]);
    end
    for (int h = 0; h < 2; h++) begin
      peak2_q[h] <= peak_of_four(peak1_q[4*h+:4]);
    end
    peak1_slot_q <= zwin_slot_q;
    peak2_slot_q <= peak1_slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak1_valid_q <= 1'b0;
      peak2_valid_q <= 1'b0;
    end else begin
      peak1_valid_q <= zwin_done_q;
      peak2_valid_q <= peak1_valid_q;
    end
  end

  // vertex ring, one entry per store slot
  vtx_t [Slots-1:0] vtx_ring_q;
  vtx_t vtx_wdata;
  vtx_t vtx_q;
  logic vtx_we;
  peak_t peak;

  // Every window of an empty crossing ties at zero, so bin 0 is taken and the
  // bin needs no clearing when no vertex is found.
  assign peak = peak_max(peak2_q[0], peak2_q[1]);
  assign vtx_wdata = '{found: peak.sum != '0, bin: peak.bin};
  assign vtx_we = peak2_valid_q;

  always_ff @(posedge clk_i) begin
    if (vtx_we) begin
      vtx_ring_q[peak2_slot_q] <= vtx_wdata;
    end
  end

  // vertex of the crossing being replayed
  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      vtx_q <= vtx_ring_q[rd_slot_i];
    end
  end

  assign vtx_o = vtx_q;

`ifndef SYNTHESIS
  // tag of the rows behind each ring entry, and whether it has been written since it was read
  tag_t zrow_tag_q;
  tag_t zwin_tag_q;
  tag_t peak1_tag_q;
  tag_t peak2_tag_q;
  tag_t [Slots-1:0] vtx_tag_q;
  logic [Slots-1:0] vtx_fresh_q;

  always_ff @(posedge clk_i) begin
    zrow_tag_q  <= lnk_row_i.hdr.tag;
    zwin_tag_q  <= zrow_tag_q;
    peak1_tag_q <= zwin_tag_q;
    peak2_tag_q <= peak1_tag_q;
    if (vtx_we) begin
      vtx_tag_q[peak2_slot_q] <= peak2_tag_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtx_fresh_q <= '0;
    end else begin
      if (rd_i) begin
        vtx_fresh_q[rd_slot_i] <= 1'b0;
      end
      if (vtx_we) begin
        vtx_fresh_q[peak2_slot_q] <= 1'b1;
      end
    end
  end

  `EUL_ASSERT(VtxWrittenBeforeRead, rd_i |-> vtx_fresh_q[rd_slot_i])
  `EUL_ASSERT(VtxTagMatch, rd_i |-> vtx_tag_q[rd_slot_i] == rd_tag_i)
`endif

endmodule
