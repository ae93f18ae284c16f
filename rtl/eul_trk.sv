`include "eul_assert.svh"

module eul_trk
  import eul_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  lnk_row_t           lnk_row_i,
    input  eg_list_t           eg_list_i,
    input  trk_cfg_t     [1:0] cfg_i,
    output eg_cat_list_t       eg_cat_o
);

  // crossing n+XingLag is being stored when the list of crossing n arrives, and the
  // ring also holds crossing n+XingLag+1, which is written during the replay
  localparam int unsigned ListDelay = TEgSorted - TLnkRow;
  localparam int unsigned XingLag = ListDelay / CyclesPerXing;
  localparam int unsigned RowAtList = ListDelay % CyclesPerXing;
  localparam int unsigned StoreSlots = XingLag + 3;
  localparam int unsigned SlotW = $clog2(StoreSlots);
  localparam int unsigned StoreDepth = 64;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned StoreW = NumTrkLanes * PayloadW;
  localparam int unsigned KeyW = TrkPtW + 2;
  localparam int unsigned ProdW = 8 + EgEtW;
  localparam int unsigned HoldDelay = 6;
  localparam int unsigned IsoSumDelay = 11;
  localparam int unsigned Latency = TEgCat - TEgSorted;

  localparam int unsigned RowSumW = TrkPtW + $clog2(NumTrkLanes);
  localparam int unsigned IsoSumW = 15;
  localparam int unsigned IsoW = ProdW + 2;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [StoreAddrW-1:0] store_addr_t;
  typedef logic [ZBinW-1:0] zbin_t;
  typedef logic [IsoSumW-1:0] iso_sum_t;
  typedef logic [IsoW-1:0] iso_margin_t;

  // per-cluster window bounds, phi wraps when the window crosses 0
  typedef struct packed {
    logic signed [EtaQW+1:0] eta_lo;
    logic signed [EtaQW+1:0] eta_hi;
    logic [PhiQW-1:0] phi_lo;
    logic [PhiQW-1:0] phi_hi;
    logic phi_wrap;
  } window_t;

  if (StoreDepth < StoreSlots * FrameWords) begin : g_depth_check
    $error("track store too shallow");
  end

  if (Latency != 16) begin : g_latency_check
    $error("track pipeline is built for 16 cycles");
  end

  // the isolation sum of row 9 is complete IsoSumDelay cycles after the list
  if (IsoSumDelay != FrameWords + 1 || IsoSumDelay <= HoldDelay + 1 ||
      IsoSumDelay >= Latency - 1) begin : g_iso_check
    $error("isolation sum out of step with the replay");
  end

  function automatic store_addr_t slot_base(slot_t slot);
    return store_addr_t'(slot) * store_addr_t'(FrameWords);
  endfunction

  function automatic key_t key_max(key_t a, key_t b);
    return (b > a) ? b : a;
  endfunction

  function automatic window_t make_window(logic [4:0] ring, logic [5:0] col, logic [EtaQW-1:0] deta,
                                          logic [PhiQW-1:0] dphi);
    window_t win;
    logic [EtaQW-1:0] eta_c;
    logic [PhiQW:0] phi_lo;
    logic [PhiQW:0] phi_hi;
    eta_c = {ring, 2'd2};
    phi_lo = {1'b0, col, 2'd2} - {1'b0, dphi};
    phi_hi = {1'b0, col, 2'd2} + {1'b0, dphi};
    win.eta_lo = $signed({2'b00, eta_c}) - $signed({2'b00, deta});
    win.eta_hi = $signed({2'b00, eta_c}) + $signed({2'b00, deta});
    win.phi_lo = phi_lo[PhiQW-1:0];
    win.phi_hi = phi_hi[PhiQW-1:0];
    win.phi_wrap = phi_lo[PhiQW] | phi_hi[PhiQW];
    return win;
  endfunction

  function automatic logic in_window(logic [EtaQW-1:0] eta, logic [PhiQW-1:0] phi, window_t win,
                                     logic phi_all);
    logic eta_ok;
    logic phi_in_lo;
    logic phi_in_hi;
    eta_ok = ($signed({2'b00, eta}) >= win.eta_lo) && ($signed({2'b00, eta}) <= win.eta_hi);
    phi_in_lo = phi >= win.phi_lo;
    phi_in_hi = phi <= win.phi_hi;
    return eta_ok & (phi_all | (win.phi_wrap ? (phi_in_lo | phi_in_hi) : (phi_in_lo & phi_in_hi)));
  endfunction

  // track store
  slot_t wslot_q;
  tag_t [StoreSlots-1:0] slot_tag_q;
  slot_t rslot;
  logic store_we;
  store_addr_t store_waddr;
  logic store_re;
  store_addr_t store_raddr;
  logic [StoreW-1:0] store_rdata;
  // verilator lint_off UNUSEDSIGNAL
  // the charge plays no part
  track_t [NumTrkLanes-1:0] rd_trk;
  // verilator lint_on UNUSEDSIGNAL

  assign store_we = lnk_row_i.hdr.valid;
  assign store_waddr = slot_base(wslot_q) + store_addr_t'(lnk_row_i.hdr.row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wslot_q <= '0;
      slot_tag_q <= '0;
    end else if (lnk_row_i.hdr.valid) begin
      if (lnk_row_i.hdr.row == row_t'(0)) begin
        slot_tag_q[wslot_q] <= lnk_row_i.hdr.tag;
      end
      if (lnk_row_i.hdr.row == row_t'(FrameWords - 1)) begin
        wslot_q <= (wslot_q == slot_t'(StoreSlots - 1)) ? '0 : wslot_q + slot_t'(1);
      end
    end
  end

  assign rslot = (wslot_q >= slot_t'(XingLag)) ? wslot_q - slot_t'(XingLag)
                                               : wslot_q + slot_t'(StoreSlots - XingLag);

  // replay, row 0 is read in the cycle the list arrives
  logic rd_run_q;
  row_t rd_row_q;
  store_addr_t rd_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_run_q  <= 1'b0;
      rd_row_q  <= '0;
      rd_base_q <= '0;
    end else if (eg_list_i.valid) begin
      rd_run_q  <= 1'b1;
      rd_row_q  <= row_t'(1);
      rd_base_q <= slot_base(rslot);
    end else if (rd_run_q) begin
      rd_run_q <= (rd_row_q != row_t'(FrameWords - 1));
      rd_row_q <= rd_row_q + row_t'(1);
    end
  end

  assign store_re = eg_list_i.valid | rd_run_q;
  assign store_raddr = eg_list_i.valid ? slot_base(rslot) : rd_base_q + store_addr_t'(rd_row_q);

  eul_ram_1r1w #(
      .Depth(StoreDepth),
      .Width(StoreW)
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(lnk_row_i.trk),
      .re_i   (store_re),
      .raddr_i(store_raddr),
      .rdata_o(store_rdata)
  );

  assign rd_trk = store_rdata;

  // vertex of each stored crossing, read with the list
  vtx_t vtx;

  eul_trk_vtx #(
      .Slots(StoreSlots)
  ) u_vtx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lnk_row_i (lnk_row_i),
      .cfg_i     (cfg_i),
      .row_slot_i(wslot_q),
      .rd_i      (eg_list_i.valid),
      .rd_slot_i (rslot),
      .rd_tag_i  (eg_list_i.tag),
      .vtx_o     (vtx)
  );

  // settings of the crossing being replayed
  window_t [NumEgSorted-1:0] win_q;
  window_t [NumEgSorted-1:0] iso_win_q;
  logic phi_all_q;
  logic iso_phi_all_q;
  logic [TrkQualW-1:0] qmin_q;
  logic [TrkQualW-1:0] iso_qmin_q;
  zbin_t vtx_dz_q;
  logic assoc_match_q;
  logic assoc_iso_q;
  // verilator lint_off UNUSEDSIGNAL
  // the vertex fields are taken from the row bank
  trk_cfg_t cfg_sel;
  // verilator lint_on UNUSEDSIGNAL

  assign cfg_sel = cfg_i[eg_list_i.tag.bank];

  always_ff @(posedge clk_i) begin
    if (eg_list_i.valid) begin
      for (int j = 0; j < NumEgSorted; j++) begin
        win_q[j] <= make_window(
            eg_list_i.eg[j].eta, eg_list_i.eg[j].phi, cfg_sel.deta, cfg_sel.dphi
        );
        iso_win_q[j] <= make_window(
            eg_list_i.eg[j].eta, eg_list_i.eg[j].phi, cfg_sel.iso_deta, cfg_sel.iso_dphi
        );
      end
      phi_all_q <= cfg_sel.dphi[PhiQW-1];
      iso_phi_all_q <= cfg_sel.iso_dphi[PhiQW-1];
      qmin_q <= cfg_sel.qmin;
      iso_qmin_q <= cfg_sel.iso_qmin;
      vtx_dz_q <= cfg_sel.vtx_dz;
      assoc_match_q <= cfg_sel.assoc_match;
      assoc_iso_q <= cfg_sel.assoc_iso;
    end
  end

  // stage valids, bit k set k+1 cycles after the list
  logic [Latency-1:0] vld_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vld_q <= '0;
    end else begin
      vld_q <= {vld_q[Latency-2:0], eg_list_i.valid};
    end
  end

  // replayed row, valid for ten cycles from the list
  logic row_vld_q;
  row_t row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_vld_q <= 1'b0;
      row_q <= '0;
    end else begin
      row_vld_q <= store_re;
      row_q <= eg_list_i.valid ? row_t'(0) : rd_row_q;
    end
  end

  // association and window flags
  logic [NumTrkLanes-1:0] assoc;
  logic [NumTrkLanes-1:0][NumEgSorted-1:0] match_win;
  logic [NumTrkLanes-1:0][NumEgSorted-1:0] iso_win;
  logic [NumTrkLanes-1:0][NumEgSorted-1:0] w_flag_d;
  logic [NumTrkLanes-1:0][NumEgSorted-1:0] w_iso_d;

  always_comb begin
    for (int i = 0; i < NumTrkLanes; i++) begin
      zbin_t bin;
      zbin_t distance;
      logic  match_ok;
      logic  iso_ok;
      bin = z_bin(rd_trk[i].z0);
      distance = (bin >= vtx.bin) ? bin - vtx.bin : vtx.bin - bin;
      assoc[i] = vtx.found & (distance <= vtx_dz_q);
      match_ok = rd_trk[i].valid & (rd_trk[i].quality >= qmin_q);
      iso_ok = rd_trk[i].valid & (rd_trk[i].quality >= iso_qmin_q);
      for (int j = 0; j < NumEgSorted; j++) begin
        match_win[i][j] = match_ok & in_window(rd_trk[i].eta, rd_trk[i].phi, win_q[j], phi_all_q);
        iso_win[i][j] = iso_ok &
            in_window(rd_trk[i].eta, rd_trk[i].phi, iso_win_q[j], iso_phi_all_q);
        w_flag_d[i][j] = match_win[i][j] & (assoc[i] | !assoc_match_q);
        w_iso_d[i][j] = iso_win[i][j] & (assoc[i] | !assoc_iso_q);
      end
    end
  end

  logic w_vld_q;
  logic w_first_q;
  logic [NumTrkLanes-1:0][NumEgSorted-1:0] w_flag_q;
  logic [NumTrkLanes-1:0][NumEgSorted-1:0] w_iso_q;
  logic [NumTrkLanes-1:0][TrkPtW-1:0] w_pt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_vld_q   <= 1'b0;
      w_first_q <= 1'b0;
    end else begin
      w_vld_q   <= row_vld_q;
      w_first_q <= row_vld_q & (row_q == row_t'(0));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumTrkLanes; i++) begin
      w_pt_q[i] <= code_to_et(rd_trk[i].pt_code);
    end
    w_flag_q <= w_flag_d;
    w_iso_q  <= w_iso_d;
  end

  // maximum tree over the eight tracks of a row, one level per stage; the
  // isolation flag below pT makes a track of the isolation set win a pT tie
  logic [2:0] m_vld_q;
  logic [2:0] m_first_q;
  key_t [NumEgSorted-1:0][3:0] m1_q;
  key_t [NumEgSorted-1:0][1:0] m2_q;
  key_t [NumEgSorted-1:0] m3_q;
  key_t [NumEgSorted-1:0][NumTrkLanes-1:0] w_key;

  always_comb begin
    for (int j = 0; j < NumEgSorted; j++) begin
      for (int i = 0; i < NumTrkLanes; i++) begin
        w_key[j][i] = {w_flag_q[i][j], w_pt_q[i], w_iso_q[i][j]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_vld_q   <= '0;
      m_first_q <= '0;
    end else begin
      m_vld_q   <= {m_vld_q[1:0], w_vld_q};
      m_first_q <= {m_first_q[1:0], w_first_q};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumEgSorted; j++) begin
      for (int p = 0; p < 4; p++) begin
        m1_q[j][p] <= key_max(w_key[j][2*p], w_key[j][2*p+1]);
      end
      for (int p = 0; p < 2; p++) begin
        m2_q[j][p] <= key_max(m1_q[j][2*p], m1_q[j][2*p+1]);
      end
      m3_q[j] <= key_max(m2_q[j][0], m2_q[j][1]);
    end
  end

  // best track over the ten rows
  key_t [NumEgSorted-1:0] best_q;

  always_ff @(posedge clk_i) begin
    if (m_vld_q[2]) begin
      for (int j = 0; j < NumEgSorted; j++) begin
        best_q[j] <= m_first_q[2] ? m3_q[j] : key_max(best_q[j], m3_q[j]);
      end
    end
  end

  // isolation sums, pairs of lanes as in the window sums, taken by the margin
  // below in the cycle they are complete
  iso_sum_t [NumEgSorted-1:0] iso_sum_q;
  logic [NumTrkLanes/2-1:0][TrkPtW:0] w_pair_sum;

  always_comb begin
    for (int p = 0; p < NumTrkLanes / 2; p++) begin
      w_pair_sum[p] = {1'b0, w_pt_q[2*p]} + {1'b0, w_pt_q[2*p+1]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumEgSorted; j++) begin
      logic [RowSumW-1:0] row_sum;
      iso_sum_t base;
      logic [IsoSumW:0] sum;
      row_sum = '0;
      for (int p = 0; p < NumTrkLanes / 2; p++) begin
        logic [1:0] member;
        logic [TrkPtW:0] term;
        member = {w_iso_q[2*p+1][j], w_iso_q[2*p][j]};
        case (member)
          2'b01:   term = {1'b0, w_pt_q[2*p]};
          2'b10:   term = {1'b0, w_pt_q[2*p+1]};
          2'b11:   term = w_pair_sum[p];
          default: term = '0;
        endcase
        row_sum += RowSumW'(term);
      end
      base = w_first_q ? '0 : iso_sum_q[j];
      sum  = (IsoSumW + 1)'(base) + (IsoSumW + 1)'(row_sum);
      iso_sum_q[j] <= sum[IsoSumW] ? '1 : sum[IsoSumW-1:0];
    end
  end

  // The sorter holds its list until the next one, ten cycles later, so the
  // clusters are taken from its output in the cycle before the ratio products.
  eg_cand_t [NumEgSorted-1:0] hold_q;
  tag_t hold_tag_q;
  vtx_t hold_vtx_q;
  logic [7:0] ratio_lo_q;
  logic [7:0] ratio_hi_q;
  logic [7:0] iso_frac_q;
  logic [7:0] hold_ratio_lo_q;
  logic [7:0] hold_ratio_hi_q;
  logic [7:0] hold_iso_frac_q;
  logic [NumEgSorted-1:0][ProdW-1:0] prod_lo_q;
  logic [NumEgSorted-1:0][ProdW-1:0] prod_hi_q;
  iso_margin_t [NumEgSorted-1:0] iso_margin_q;

  always_ff @(posedge clk_i) begin
    if (eg_list_i.valid) begin
      ratio_lo_q <= cfg_sel.ratio_lo;
      ratio_hi_q <= cfg_sel.ratio_hi;
      iso_frac_q <= cfg_sel.iso_frac;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[HoldDelay-1]) begin
      hold_q <= eg_list_i.eg;
      hold_tag_q <= eg_list_i.tag;
      hold_vtx_q <= vtx;
      hold_ratio_lo_q <= ratio_lo_q;
      hold_ratio_hi_q <= ratio_hi_q;
      hold_iso_frac_q <= iso_frac_q;
    end
  end

  // ratio bounds on the cluster ET, compared with 16 pT
  always_ff @(posedge clk_i) begin
    if (vld_q[HoldDelay]) begin
      for (int j = 0; j < NumEgSorted; j++) begin
        prod_lo_q[j] <= ProdW'(hold_ratio_lo_q) * ProdW'(hold_q[j].et);
        prod_hi_q[j] <= ProdW'(hold_ratio_hi_q) * ProdW'(hold_q[j].et);
      end
    end
  end

  // The next crossing clears the isolation sum one cycle after it is complete,
  // so it is subtracted from the isolation product in that cycle. The category
  // stage then only adds 64 times the pT of the best track.
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumEgSorted; j++) begin
      if (vld_q[HoldDelay]) begin
        iso_margin_q[j] <= IsoW'(hold_iso_frac_q) * IsoW'(hold_q[j].et);
      end else if (vld_q[IsoSumDelay]) begin
        iso_margin_q[j] <= iso_margin_q[j] - IsoW'({iso_sum_q[j], 6'd0});
      end
    end
  end

  // category and isolation
  eg_obj_t [NumEgSorted-1:0] cat_d;

  always_comb begin
    for (int j = 0; j < NumEgSorted; j++) begin
      logic [TrkPtW-1:0] pt;
      logic [ProdW-1:0] pt16;
      iso_margin_t margin;
      pt = best_q[j][KeyW-2:1];
      pt16 = ProdW'({pt, 4'd0});
      margin = iso_margin_q[j];
      if (best_q[j][KeyW-1] && best_q[j][0]) begin
        margin += IsoW'({pt, 6'd0});
      end
      cat_d[j].cand = hold_q[j];
      cat_d[j].trk_iso = hold_q[j].valid & !margin[IsoW-1];
      if (!hold_q[j].valid || !best_q[j][KeyW-1]) begin
        cat_d[j].cat = EgCatNoTrack;
      end else if (pt16 >= prod_lo_q[j] && pt16 <= prod_hi_q[j]) begin
        cat_d[j].cat = EgCatGood;
      end else begin
        cat_d[j].cat = EgCatMismatch;
      end
    end
  end

  logic cat_valid_q;
  tag_t cat_tag_q;
  vtx_t cat_vtx_q;
  eg_obj_t [NumEgSorted-1:0] cat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cat_valid_q <= 1'b0;
    end else begin
      cat_valid_q <= vld_q[Latency-2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (vld_q[Latency-2]) begin
      cat_tag_q <= hold_tag_q;
      cat_vtx_q <= hold_vtx_q;
      cat_q <= cat_d;
    end
  end

  assign eg_cat_o = '{valid: cat_valid_q, tag: cat_tag_q, vtx: cat_vtx_q, eg: cat_q};

  `EUL_SINCE_RESET(settled_q, 32)

  // row stream and schedule checks
  `EUL_ASSERT_ROWS(LnkRow, lnk_row_i.hdr.valid, lnk_row_i.hdr.row, lnk_row_i.hdr.tag, FrameWords)
  `EUL_ASSERT(ListWithRows,
              eg_list_i.valid |-> lnk_row_i.hdr.valid && lnk_row_i.hdr.row == row_t'(RowAtList))
  `EUL_ASSERT(ListTagMatch, eg_list_i.valid |-> slot_tag_q[rslot] == eg_list_i.tag)
  // verilator lint_off TICKCOUNT
  // a long $past is fine in a simulation-only check
  `EUL_ASSERT(CatLatency, settled_q > Latency |-> eg_cat_o.valid == $past(eg_list_i.valid, Latency))
  `EUL_ASSERT(CatTag, settled_q > Latency && eg_cat_o.valid |-> eg_cat_o.tag == $past
                      (eg_list_i.tag, Latency))
  // verilator lint_on TICKCOUNT
  for (genvar k = 1; k < CyclesPerXing; k++) begin : g_list_spacing
    `EUL_ASSERT(ListSpacing, settled_q > k && eg_list_i.valid |-> !$past(eg_list_i.valid, k))
  end
  `EUL_ASSERT(ReplayRows, vld_q[0] |-> row_vld_q && row_q == row_t'(0))
  `EUL_ASSERT(ListHeld, |vld_q[HoldDelay-1:0] |-> $stable(eg_list_i.eg) && $stable(eg_list_i.tag))
  `EUL_ASSERT(IsoSumStart, vld_q[1] |-> w_vld_q && w_first_q)

endmodule
