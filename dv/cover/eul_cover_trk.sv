`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_trk
  import eul_pkg::*;
#(
    parameter int unsigned IsoSumW = 15,
    localparam int unsigned KeyW = TrkPtW + 2
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        row_valid_i,
    input logic                                        row_first_i,
    input logic     [NumTrkLanes-1:0][NumEgSorted-1:0] flag_i,
    input eg_cand_t [NumEgSorted-1:0]                  list_i,
    // replay
    input logic                                        list_valid_i,
    input logic                                        list_assoc_match_i,
    input logic                                        rd_valid_i,
    input track_t   [NumTrkLanes-1:0]                  rd_trk_i,
    input vtx_t                                        vtx_i,
    input logic     [      ZBinW-1:0]                  vtx_dz_i,
    input logic     [   TrkQualW-1:0]                  qmin_i,
    input logic     [   TrkQualW-1:0]                  iso_qmin_i,
    input logic                                        assoc_match_i,
    input logic                                        assoc_iso_i,
    input logic     [NumTrkLanes-1:0]                  assoc_i,
    input logic     [NumTrkLanes-1:0][NumEgSorted-1:0] match_win_i,
    input logic     [NumTrkLanes-1:0][NumEgSorted-1:0] iso_win_i,
    input logic     [NumTrkLanes-1:0][NumEgSorted-1:0] flag_d_i,
    input logic     [NumTrkLanes-1:0][NumEgSorted-1:0] iso_d_i,
    // isolation and category
    input logic                                        iso_done_i,
    input logic     [NumEgSorted-1:0][    IsoSumW-1:0] iso_sum_i,
    input eg_cand_t [NumEgSorted-1:0]                  hold_i,
    input logic                                        cat_en_i,
    input logic     [NumEgSorted-1:0][       KeyW-1:0] best_i
);

  localparam row_t LastRow = row_t'(FrameWords - 1);

  // every track of the row in the window of cluster j
  logic [NumEgSorted-1:0] row_full;

  always_comb begin
    for (int j = 0; j < NumEgSorted; j++) begin
      row_full[j] = 1'b1;
      for (int i = 0; i < NumTrkLanes; i++) begin
        row_full[j] &= flag_i[i][j];
      end
    end
  end

  // full over the rows replayed so far
  row_t row_q;
  logic [NumEgSorted-1:0] full_q;
  logic [NumEgSorted-1:0] cluster_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      full_q <= '0;
      cluster_q <= '0;
    end else if (row_valid_i) begin
      if (row_first_i) begin
        row_q  <= row_t'(1);
        full_q <= row_full;
        for (int j = 0; j < NumEgSorted; j++) begin
          cluster_q[j] <= list_i[j].valid;
        end
      end else begin
        row_q  <= row_q + row_t'(1);
        full_q <= full_q & row_full;
      end
    end
  end

  `EUL_COVER(AllTracksInWindow,
             row_valid_i && !row_first_i && (row_q == LastRow) && |(full_q & row_full & cluster_q))

  // replay: clusters of the crossing, and tracks left out by association alone
  logic [NumEgSorted-1:0] rd_cluster_q;
  logic [CyclesPerXing-1:0] list_age_q;
  logic match_assoc_only;
  logic iso_assoc_only;
  logic at_qmin;
  logic at_iso_qmin;
  logic at_vtx_dz;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cluster_q <= '0;
      list_age_q   <= '0;
    end else begin
      list_age_q <= {list_age_q[CyclesPerXing-2:0], list_valid_i};
      if (list_valid_i) begin
        for (int j = 0; j < NumEgSorted; j++) begin
          rd_cluster_q[j] <= list_i[j].valid;
        end
      end
    end
  end

  always_comb begin
    match_assoc_only = 1'b0;
    iso_assoc_only = 1'b0;
    at_qmin = 1'b0;
    at_iso_qmin = 1'b0;
    at_vtx_dz = 1'b0;
    for (int i = 0; i < NumTrkLanes; i++) begin
      logic [ZBinW-1:0] bin;
      bin = rd_trk_i[i].z0 + ZBinW'(16);
      for (int j = 0; j < NumEgSorted; j++) begin
        if (rd_cluster_q[j]) begin
          match_assoc_only |= match_win_i[i][j] & !assoc_i[i] & assoc_match_i;
          iso_assoc_only |= iso_win_i[i][j] & !assoc_i[i] & assoc_iso_i;
          at_qmin |= flag_d_i[i][j] && qmin_i != '0 && rd_trk_i[i].quality == qmin_i;
          at_iso_qmin |= iso_d_i[i][j] && iso_qmin_i != '0 && rd_trk_i[i].quality == iso_qmin_i;
        end
      end
      at_vtx_dz |= rd_trk_i[i].valid && assoc_i[i] && vtx_i.found &&
          (bin >= vtx_i.bin ? bin - vtx_i.bin : vtx_i.bin - bin) == vtx_dz_i;
    end
  end

  `EUL_COVER(MatchAssocOnly, rd_valid_i && match_assoc_only)
  `EUL_COVER(IsoAssocOnly, rd_valid_i && iso_assoc_only)
  `EUL_COVER(QualityAtQmin, rd_valid_i && at_qmin)
  `EUL_COVER(QualityAtIsoQmin, rd_valid_i && at_iso_qmin)
  `EUL_COVER(AssocAtVtxDz, rd_valid_i && at_vtx_dz)
  `EUL_COVER(AssocMatchSwap,
             list_valid_i && list_age_q[CyclesPerXing-1] && list_assoc_match_i != assoc_match_i)

  // isolation sum and the best track against the isolation set
  logic iso_saturated;
  logic best_inside;
  logic best_outside;

  always_comb begin
    iso_saturated = 1'b0;
    best_inside   = 1'b0;
    best_outside  = 1'b0;
    for (int j = 0; j < NumEgSorted; j++) begin
      iso_saturated |= hold_i[j].valid && iso_sum_i[j] == '1;
      best_inside |= hold_i[j].valid && best_i[j][KeyW-1] && best_i[j][0];
      best_outside |= hold_i[j].valid && best_i[j][KeyW-1] && !best_i[j][0];
    end
  end

  `EUL_COVER(IsoSumSaturated, iso_done_i && iso_saturated)
  `EUL_COVER(IsoBestInside, cat_en_i && best_inside)
  `EUL_COVER(IsoBestOutside, cat_en_i && best_outside)

endmodule

bind eul_trk eul_cover_trk #(
    .IsoSumW(IsoSumW)
) u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .row_valid_i       (w_vld_q),
    .row_first_i       (w_first_q),
    .flag_i            (w_flag_q),
    .list_i            (eg_list_i.eg),
    .list_valid_i      (eg_list_i.valid),
    .list_assoc_match_i(cfg_sel.assoc_match),
    .rd_valid_i        (row_vld_q),
    .rd_trk_i          (rd_trk),
    .vtx_i             (vtx),
    .vtx_dz_i          (vtx_dz_q),
    .qmin_i            (qmin_q),
    .iso_qmin_i        (iso_qmin_q),
    .assoc_match_i     (assoc_match_q),
    .assoc_iso_i       (assoc_iso_q),
    .assoc_i           (assoc),
    .match_win_i       (match_win),
    .iso_win_i         (iso_win),
    .flag_d_i          (w_flag_d),
    .iso_d_i           (w_iso_d),
    .iso_done_i        (vld_q[IsoSumDelay]),
    .iso_sum_i         (iso_sum_q),
    .hold_i            (hold_q),
    .cat_en_i          (vld_q[Latency-2]),
    .best_i            (best_q)
);

module eul_cover_trk_vtx
  import eul_pkg::*;
#(
    parameter int unsigned ZSumW = TrkPtW + $clog2(NumTracks)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 lnk_valid_i,
    input row_t                                 lnk_row_i,
    input track_t [NumTrkLanes-1:0]             lnk_trk_i,
    input logic   [   TrkQualW-1:0]             lnk_qmin_i,
    input logic                                 zrow_first_i,
    input logic                                 zrow_last_i,
    input logic   [NumTrkLanes-1:0][ ZBinW-1:0] zrow_bin_i,
    input logic   [NumTrkLanes-1:0][TrkPtW-1:0] zrow_weight_i,
    input logic                                 zwin_done_i,
    input logic   [   NumZBins-1:0][ ZSumW-1:0] zwin_i,
    input logic                                 vtx_we_i,
    input vtx_t                                 vtx_wdata_i
);

  localparam row_t LastRow = row_t'(FrameWords - 1);

  // crossing summaries, latched at the last row and read at the vertex write
  logic [NumZBins-1:0] zrow_occ;
  logic [NumZBins-1:0] occ_q;
  logic [NumZBins-1:0] occ_done_q;
  logic any_valid;
  logic any_valid_q;
  logic any_valid_done_q;

  always_comb begin
    zrow_occ = '0;
    for (int i = 0; i < NumTrkLanes; i++) begin
      if (zrow_weight_i[i] != '0) begin
        zrow_occ[zrow_bin_i[i]] = 1'b1;
      end
    end
    any_valid = 1'b0;
    for (int i = 0; i < NumTrkLanes; i++) begin
      any_valid |= lnk_trk_i[i].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
      occ_done_q <= '0;
      any_valid_q <= 1'b0;
      any_valid_done_q <= 1'b0;
    end else begin
      occ_q <= (zrow_first_i ? '0 : occ_q) | zrow_occ;
      if (zrow_last_i) begin
        occ_done_q <= occ_q | zrow_occ;
      end
      if (lnk_valid_i) begin
        any_valid_q <= (lnk_row_i == '0 ? 1'b0 : any_valid_q) | any_valid;
        if (lnk_row_i == LastRow) begin
          any_valid_done_q <= any_valid_q | any_valid;
        end
      end
    end
  end

  // largest window sums of the finished crossing
  logic [ZSumW-1:0] zwin_max;
  logic [ZBinW-1:0] zwin_low;
  int zwin_ties;
  logic tie_q;
  logic [ZBinW-1:0] tie_low_q;

  always_comb begin
    zwin_max = '0;
    zwin_low = '0;
    for (int m = 0; m < NumZBins; m++) begin
      if (zwin_i[m] > zwin_max) begin
        zwin_max = zwin_i[m];
        zwin_low = ZBinW'(m);
      end
    end
    zwin_ties = 0;
    for (int m = 0; m < NumZBins; m++) begin
      if (zwin_i[m] == zwin_max) begin
        zwin_ties++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tie_q <= 1'b0;
      tie_low_q <= '0;
    end else if (zwin_done_i) begin
      tie_q <= zwin_max != '0 && zwin_ties > 1;
      tie_low_q <= zwin_low;
    end
  end

  `EUL_COVER(VtxAtBinZero, vtx_we_i && vtx_wdata_i.found && vtx_wdata_i.bin == '0)

  // vertex one below the top bin, from tracks in the top bin only
  logic upper_edge;

  assign upper_edge = vtx_wdata_i.found && vtx_wdata_i.bin == ZBinW'(NumZBins - 2) &&
      occ_done_q == NumZBins'(1) << (NumZBins - 1);

  `EUL_COVER(VtxUpperEdge, vtx_we_i && upper_edge)
  `EUL_COVER(VtxWindowTie, vtx_we_i && tie_q && vtx_wdata_i.found && vtx_wdata_i.bin == tie_low_q)
  `EUL_COVER(VtxNoneWithTracks, vtx_we_i && !vtx_wdata_i.found && any_valid_done_q)

  // vertices of back-to-back crossings at least half the range apart
  vtx_t last_vtx_q;
  logic [CyclesPerXing-1:0] vtx_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_vtx_q <= '0;
      vtx_age_q  <= '0;
    end else begin
      vtx_age_q <= {vtx_age_q[CyclesPerXing-2:0], vtx_we_i};
      if (vtx_we_i) begin
        last_vtx_q <= vtx_wdata_i;
      end
    end
  end

  logic far_apart;

  assign far_apart = vtx_wdata_i.found && last_vtx_q.found &&
      ({1'b0, vtx_wdata_i.bin} >= {1'b0, last_vtx_q.bin} + 6'd16 ||
       {1'b0, last_vtx_q.bin} >= {1'b0, vtx_wdata_i.bin} + 6'd16);

  `EUL_COVER(VtxJump, vtx_we_i && vtx_age_q[CyclesPerXing-1] && far_apart)

  // tracks at the vertex quality cut as they arrive
  logic at_vtx_qmin;

  always_comb begin
    at_vtx_qmin = 1'b0;
    for (int i = 0; i < NumTrkLanes; i++) begin
      at_vtx_qmin |= lnk_trk_i[i].valid && lnk_qmin_i != '0 && lnk_trk_i[i].quality == lnk_qmin_i;
    end
  end

  `EUL_COVER(QualityAtVtxQmin, lnk_valid_i && at_vtx_qmin)

endmodule

bind eul_trk_vtx eul_cover_trk_vtx #(
    .ZSumW(ZSumW)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lnk_valid_i  (lnk_row_i.hdr.valid),
    .lnk_row_i    (lnk_row_i.hdr.row),
    .lnk_trk_i    (row_trk),
    .lnk_qmin_i   (row_qmin),
    .zrow_first_i (zrow_first_q),
    .zrow_last_i  (zrow_last_q),
    .zrow_bin_i   (zrow_bin_q),
    .zrow_weight_i(zrow_weight_q),
    .zwin_done_i  (zwin_done_q),
    .zwin_i       (zwin_q),
    .vtx_we_i     (vtx_we),
    .vtx_wdata_i  (vtx_wdata)
);
