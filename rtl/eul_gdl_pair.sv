`include "eul_assert.svh"

module eul_gdl_pair
  import eul_pkg::*;
  import eul_gdl_pkg::*;
  import eul_gdl_trig_pkg::*;
#(
    // fewer lanes only for a reduced layout run
    parameter int unsigned NumBuiltLanes = PairLanes
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  eg_list_t  eg_list_i,
    input  jet_list_t jet_i,
    input  mu_list_t  mu_i,
    output pair_set_t pair_o,
    output tag_t      pair_tag_o
);

  localparam int unsigned PairSlots = CyclesPerXing;
  localparam int unsigned NumSpare = PairLanes * PairSlots - NumPairs;
  localparam int unsigned NumObjs = 3 * NumLead;
  localparam int unsigned ProdW = 2 * PairEW;
  localparam int unsigned FactorW = CoshW;
  localparam int unsigned HalfW = ProdW / 2;
  localparam int unsigned PartW = HalfW + FactorW;
  localparam int unsigned M2Shift = 9;
  localparam int unsigned LastSlot = PairSlots - 1;

  // cycles after the strobe: slot k of every lane is selected in PairStart + k,
  // and the kinematics load once the last slot leaves its lane, in the gap
  // between the engine reads of two crossings
  localparam int unsigned PairLatency = 5;
  localparam int unsigned HoldLoad = PairStart + LastSlot + PairLatency + 1;

  // pairs in the order they are processed: those without jets first, because
  // jets arrive last, and those with e/gamma before the e/gamma list changes
  function automatic int order_pair(int o);
    int result;
    if (o < 6) begin
      result = o;
    end else if (o < 22) begin
      result = 3 * NumSamePairs + NumCrossPairs + (o - 6);
    end else if (o < 28) begin
      result = 2 * NumSamePairs + (o - 22);
    end else if (o < 44) begin
      result = 3 * NumSamePairs + (o - 28);
    end else if (o < 50) begin
      result = NumSamePairs + (o - 44);
    end else begin
      result = 3 * NumSamePairs + 2 * NumCrossPairs + (o - 50);
    end
    return result;
  endfunction

  // pair of lane l in slot k, -1 for a spare slot
  function automatic int slot_pair(int l, int k);
    int o;
    o = PairLanes * k + l - int'(NumSpare);
    return (o < 0) ? -1 : order_pair(o);
  endfunction

  // objects 0 to 3 are e/gamma, 4 to 7 jets, 8 to 11 muons
  function automatic int pair_obj(int p, bit second);
    int c;
    int s;
    int result;
    if (p < 3 * NumSamePairs) begin
      c = p / NumSamePairs;
      s = p % NumSamePairs;
      result = NumLead * c + (second ? same_second(s) : same_first(s));
    end else begin
      c = (p - 3 * NumSamePairs) / NumCrossPairs;
      s = (p - 3 * NumSamePairs) % NumCrossPairs;
      if (c == 0) begin
        result = second ? NumLead + s % NumLead : s / NumLead;
      end else if (c == 1) begin
        result = second ? 2 * NumLead + s % NumLead : s / NumLead;
      end else begin
        result = second ? 2 * NumLead + s % NumLead : NumLead + s / NumLead;
      end
    end
    return result;
  endfunction

  // earliest and latest slot that touches a list, for the schedule checks
  function automatic int list_slot(int list, bit latest);
    int found;
    found = latest ? -1 : int'(PairSlots);
    for (int k = 0; k < int'(PairSlots); k++) begin
      for (int l = 0; l < int'(PairLanes); l++) begin
        int p;
        p = slot_pair(l, k);
        if (p >= 0 && (pair_obj(
                p, 1'b0
            ) / NumLead == list || pair_obj(
                p, 1'b1
            ) / NumLead == list)) begin
          found = latest ? ((k > found) ? k : found) : ((k < found) ? k : found);
        end
      end
    end
    return found;
  endfunction

  if (PairStart + list_slot(0, 1'b1) >= TEgSorted + CyclesPerXing) begin : g_eg_check
    $error("an e/gamma pair is selected after the sorted list has changed");
  end

  if (PairStart + list_slot(
          1, 1'b0
      ) < TJetSorted || PairStart + list_slot(
          1, 1'b1
      ) >= TJetSorted + CyclesPerXing) begin : g_jet_check
    $error("a jet pair is selected outside the jet list of its crossing");
  end

  if (HoldLoad < TVector || HoldLoad > TVector + 2) begin : g_hold_check
    $error("pair kinematics must change only between the engine reads of two crossings");
  end

  if (slot_pair(PairLanes - 1, LastSlot) < 0 || slot_pair(0, LastSlot) < 0) begin : g_last_check
    $error("the last slot must be full, as it loads the kinematics directly");
  end

  // lane 0 also times the tag
  if (NumBuiltLanes < 1 || NumBuiltLanes > PairLanes) begin : g_lanes_check
    $error("eul_gdl_pair: NumBuiltLanes outside 1 to PairLanes");
  end

  // start pulses; the muon list is taken from the held lists in the cycle before
  // slot 0, and the tag is passed on at the last slot, because both are replaced
  // by the next crossing before this one's kinematics load
  typedef struct packed {
    logic [MuPtW-1:0] pt;
    logic [EtaQW-1:0] eta;
    logic [PhiQW-1:0] phi;
  } mu_lead_t;

  logic [1:0] go_q;
  mu_lead_t [NumLead-1:0] mu_lead_q;
  tag_t tag_q;
  tag_t last_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= '0;
      mu_lead_q <= '0;
      tag_q <= '0;
    end else begin
      go_q <= {go_q[0], eg_list_i.valid};
      if (go_q[1]) begin
        for (int i = 0; i < NumLead; i++) begin
          mu_lead_q[i] <= '{pt: mu_i.mu[i].pt, eta: mu_i.mu[i].eta, phi: mu_i.mu[i].phi};
        end
        tag_q <= eg_list_i.tag;
      end
    end
  end

  // common positions in quarter units
  logic [NumObjs-1:0][PairEW-1:0] obj_e;
  logic [NumObjs-1:0][ EtaQW-1:0] obj_y;
  logic [NumObjs-1:0][ PhiQW-1:0] obj_p;

  always_comb begin
    for (int i = 0; i < NumLead; i++) begin
      obj_e[i] = PairEW'(eg_list_i.eg[i].et);
      obj_y[i] = {eg_list_i.eg[i].eta, 2'b10};
      obj_p[i] = {eg_list_i.eg[i].phi, 2'b10};
      obj_e[NumLead+i] = PairEW'(jet_i.jet[i].et);
      obj_y[NumLead+i] = {jet_i.jet[i].eta, 3'b000};
      obj_p[NumLead+i] = {jet_i.jet[i].phi + 5'd1, 3'b000};
      obj_e[2*NumLead+i] = PairEW'(mu_lead_q[i].pt);
      obj_y[2*NumLead+i] = mu_lead_q[i].eta;
      obj_p[2*NumLead+i] = mu_lead_q[i].phi;
    end
  end

  // lanes
  logic [PairSlots-1:0] sel_q[PairLanes];
  logic [PairSlots-1:0] wr_q[PairLanes];
  logic [M2W-1:0] lane_m2[PairLanes];
  logic [EtaQW-1:0] lane_deta[PairLanes];
  logic [PhiQW-1:0] lane_dphi[PairLanes];

  for (genvar l = 0; l < PairLanes; l++) begin : g_lane
    if (l < NumBuiltLanes) begin : g_built
      // slot selects and result writes, one copy per lane
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sel_q[l] <= '0;
          wr_q[l]  <= '0;
        end else begin
          sel_q[l] <= {sel_q[l][PairSlots-2:0], go_q[1]};
          wr_q[l]  <= {wr_q[l][PairSlots-2:0], sel_q[l][PairLatency-1]};
        end
      end

      // objects of the slot
      logic [PairEW-1:0] e1_d;
      logic [PairEW-1:0] e2_d;
      logic [ EtaQW-1:0] y1_d;
      logic [ EtaQW-1:0] y2_d;
      logic [ PhiQW-1:0] p1_d;
      logic [ PhiQW-1:0] p2_d;

      always_comb begin
        e1_d = '0;
        e2_d = '0;
        y1_d = '0;
        y2_d = '0;
        p1_d = '0;
        p2_d = '0;
        for (int k = 0; k < PairSlots; k++) begin
          if (slot_pair(l, k) >= 0 && sel_q[l][k]) begin
            e1_d |= obj_e[pair_obj(slot_pair(l, k), 1'b0)];
            e2_d |= obj_e[pair_obj(slot_pair(l, k), 1'b1)];
            y1_d |= obj_y[pair_obj(slot_pair(l, k), 1'b0)];
            y2_d |= obj_y[pair_obj(slot_pair(l, k), 1'b1)];
            p1_d |= obj_p[pair_obj(slot_pair(l, k), 1'b0)];
            p2_d |= obj_p[pair_obj(slot_pair(l, k), 1'b1)];
          end
        end
      end

      logic [PairEW-1:0] e1_q;
      logic [PairEW-1:0] e2_q;
      logic [ EtaQW-1:0] y1_q;
      logic [ EtaQW-1:0] y2_q;
      logic [ PhiQW-1:0] p1_q;
      logic [ PhiQW-1:0] p2_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          e1_q <= '0;
          e2_q <= '0;
          y1_q <= '0;
          y2_q <= '0;
          p1_q <= '0;
          p2_q <= '0;
        end else begin
          e1_q <= e1_d;
          e2_q <= e2_d;
          y1_q <= y1_d;
          y2_q <= y2_d;
          p1_q <= p1_d;
          p2_q <= p2_d;
        end
      end

      // distances and the energy product
      logic [  EtaQW:0] deta_up;
      logic [EtaQW-1:0] deta_down;
      logic [PhiQW-1:0] dphi_up;
      logic [PhiQW-1:0] dphi_down;
      logic [ProdW-1:0] prod_q;
      logic [EtaQW-1:0] deta_q;
      logic [PhiQW-1:0] dphi_q;

      assign deta_up   = {1'b0, y1_q} - {1'b0, y2_q};
      assign deta_down = y2_q - y1_q;
      assign dphi_up   = p1_q - p2_q;
      assign dphi_down = p2_q - p1_q;

      // the short way round the phi ring is at most half of it
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          prod_q <= '0;
          deta_q <= '0;
          dphi_q <= '0;
        end else begin
          prod_q <= e1_q * e2_q;
          deta_q <= deta_up[EtaQW] ? deta_down : deta_up[EtaQW-1:0];
          dphi_q <= (dphi_up <= PhiQW'(128)) ? dphi_up : dphi_down;
        end
      end

      // angular factor CH[deta] - CS[dphi], never negative
      logic signed [FactorW:0] factor;
      logic [FactorW-1:0] factor_q;
      logic [ProdW-1:0] prod2_q;
      logic [EtaQW-1:0] deta2_q;
      logic [PhiQW-1:0] dphi2_q;

      assign factor = $signed({1'b0, CoshTbl[deta_q]}) - (FactorW + 1)'(CosTbl[dphi_q]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          factor_q <= '0;
          prod2_q  <= '0;
          deta2_q  <= '0;
          dphi2_q  <= '0;
        end else begin
          factor_q <= factor[FactorW-1:0];
          prod2_q  <= prod_q;
          deta2_q  <= deta_q;
          dphi2_q  <= dphi_q;
        end
      end

      // product times factor in two halves, one 16x14 multiply per stage; the low
      // half keeps only the bits above the division by 512
      // verilator lint_off UNUSEDSIGNAL
      // the bits below the division by 512 are dropped
      logic [PartW-1:0] low;
      // verilator lint_on UNUSEDSIGNAL
      logic [PartW-M2Shift-1:0] low_q;
      logic [HalfW-1:0] prod_high_q;
      logic [FactorW-1:0] factor3_q;
      logic [EtaQW-1:0] deta3_q;
      logic [PhiQW-1:0] dphi3_q;

      assign low = prod2_q[HalfW-1:0] * factor_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          low_q <= '0;
          prod_high_q <= '0;
          factor3_q <= '0;
          deta3_q <= '0;
          dphi3_q <= '0;
        end else begin
          low_q <= low[PartW-1:M2Shift];
          prod_high_q <= prod2_q[ProdW-1:HalfW];
          factor3_q <= factor_q;
          deta3_q <= deta2_q;
          dphi3_q <= dphi2_q;
        end
      end

      logic [PartW-M2Shift-1:0] low4_q;
      logic [PartW-1:0] high_q;
      logic [EtaQW-1:0] deta4_q;
      logic [PhiQW-1:0] dphi4_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          low4_q  <= '0;
          high_q  <= '0;
          deta4_q <= '0;
          dphi4_q <= '0;
        end else begin
          low4_q  <= low_q;
          high_q  <= prod_high_q * factor3_q;
          deta4_q <= deta3_q;
          dphi4_q <= dphi3_q;
        end
      end

      // M2 = floor(prod * factor / 512) = high * 128 + low[29:9], saturated to 32 bits
      logic [PartW-1:0] upper;

      assign upper = high_q + PartW'(low4_q[PartW-M2Shift-1:HalfW-M2Shift]);
      assign lane_m2[l] = (|upper[PartW-1:M2W-HalfW+M2Shift]) ? '1 :
          {upper[M2W-HalfW+M2Shift-1:0], low4_q[HalfW-M2Shift-1:0]};
      assign lane_deta[l] = deta4_q;
      assign lane_dphi[l] = dphi4_q;

      `EUL_ASSERT(FactorPositive, !factor[FactorW])
      `EUL_ASSERT(DphiRange, dphi_q <= PhiQW'(128))
      `EUL_ASSERT(OneSlot, $onehot0(sel_q[l]) && $onehot0(wr_q[l]))
    end else begin : g_unbuilt
      assign sel_q[l]     = '0;
      assign wr_q[l]      = '0;
      assign lane_m2[l]   = '0;
      assign lane_deta[l] = '0;
      assign lane_dphi[l] = '0;
    end
  end

  // results of the first nine slots wait for the load; the last slot loads directly
  pair_kin_t stage_q[NumPairs];
  pair_kin_t hold_q[NumPairs];
  logic load_q[NumPairs];
  pair_kin_t [NumPairs-1:0] hold;
  logic tag_load_q;
  tag_t hold_tag_q;

  for (genvar l = 0; l < PairLanes; l++) begin : g_write
    for (genvar k = 0; k < PairSlots; k++) begin : g_slot
      localparam int P = slot_pair(l, k);
      if (P >= 0) begin : g_pair
        if (k < LastSlot) begin : g_stage
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              stage_q[P] <= '0;
            end else if (wr_q[l][k]) begin
              stage_q[P] <= '{m2: lane_m2[l], dphi: lane_dphi[l], deta: lane_deta[l]};
            end
          end
        end else begin : g_direct
          assign stage_q[P] = '{m2: lane_m2[l], dphi: lane_dphi[l], deta: lane_deta[l]};
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            load_q[P] <= 1'b0;
            hold_q[P] <= '0;
          end else begin
            load_q[P] <= wr_q[l][LastSlot-1];
            if (load_q[P]) begin
              hold_q[P] <= stage_q[P];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_tag_q <= '0;
      tag_load_q <= 1'b0;
      hold_tag_q <= '0;
    end else begin
      if (sel_q[0][LastSlot]) begin
        last_tag_q <= tag_q;
      end
      tag_load_q <= wr_q[0][LastSlot-1];
      if (tag_load_q) begin
        hold_tag_q <= last_tag_q;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      hold[p] = hold_q[p];
    end
  end

  assign pair_o = pair_set_t'(hold);
  assign pair_tag_o = hold_tag_q;

  `EUL_SINCE_RESET(settled_q, 6)

  // the lists of a crossing are in place for every slot that reads them
  `EUL_ASSERT(MuTag, go_q[1] |-> mu_i.valid && mu_i.tag == eg_list_i.tag)
  `EUL_ASSERT(JetTag, jet_i.valid |-> jet_i.tag == tag_q)
  `EUL_ASSERT(EgHeld, settled_q > 1 && !eg_list_i.valid |-> $stable(eg_list_i.eg) && $stable
                      (eg_list_i.tag))
  `EUL_ASSERT(JetHeld, settled_q > 1 && !jet_i.valid |-> $stable(jet_i.jet) && $stable(jet_i.tag))
  logic last_sel;

  assign last_sel = sel_q[0][LastSlot];

  `EUL_ASSERT(LoadAfterLastSlot, tag_load_q |-> $past(last_sel, PairLatency))

endmodule
