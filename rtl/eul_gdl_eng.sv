`include "eul_assert.svh"

module eul_gdl_eng
  import eul_pkg::*;
  import eul_gdl_pkg::*;
#(
    parameter int unsigned Copies = 1
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               word_valid_i,
    input  logic        [  TblRowIdxW-1:0]                     word_row_i,
    input  cond_store_t                                        word_i,
    input  eg_obj_t     [ NumEgSorted-1:0]                     eg_i,
    input  jet_t        [NumJetSorted-1:0]                     jet_i,
    input  muon_t       [ NumMuSorted-1:0]                     mu_i,
    input  tau_t        [NumTauSorted-1:0]                     tau_i,
    input  logic        [            31:0]                     sum_bits_i,
    input  logic signed [      ScoreW-1:0]                     score_i,
    input  pair_set_t                                          pair_i,
    output logic        [      Copies-1:0][CondsPerEngine-1:0] cond_o
);

  localparam int unsigned NumObjSlots = (NumEgSorted > NumJetSorted) ? NumEgSorted : NumJetSorted;

  // cuts of one leg
  typedef struct packed {
    logic [CondThrW-1:0] thr;
    logic [EtaQW-1:0] eta_min;
    logic [EtaQW-1:0] eta_max;
    logic [7:0] sel;
  } cuts_t;

  // pair windows
  typedef struct packed {
    logic deta_en;
    logic dphi_en;
    logic m2_en;
    logic [EtaQW-1:0] deta_min;
    logic [EtaQW-1:0] deta_max;
    logic [PhiQW-1:0] dphi_min;
    logic [PhiQW-1:0] dphi_max;
    logic [M2W-1:0] m2_min;
    logic [M2W-1:0] m2_max;
  } windows_t;

  function automatic pair_class_e pair_class(cond_type_e kind, cond_obj_e obj_a, cond_obj_e obj_b);
    cond_obj_e   lo;
    cond_obj_e   hi;
    pair_class_e result;
    lo = (obj_a < obj_b) ? obj_a : obj_b;
    hi = (obj_a < obj_b) ? obj_b : obj_a;
    result = PairNone;
    if (kind == CondPair && hi < ObjNone) begin
      unique case ({
        lo, hi
      })
        {ObjEg, ObjEg} :   result = PairEgEg;
        {ObjJet, ObjJet} : result = PairJetJet;
        {ObjMu, ObjMu} :   result = PairMuMu;
        {ObjEg, ObjJet} :  result = PairEgJet;
        {ObjEg, ObjMu} :   result = PairEgMu;
        {ObjJet, ObjMu} :  result = PairJetMu;
        default:           result = PairNone;
      endcase
    end
    return result;
  endfunction

  function automatic logic leg_pass(cond_obj_e obj, cuts_t cuts, int unsigned i,
                                    eg_obj_t [NumEgSorted-1:0] eg, jet_t [NumJetSorted-1:0] jet,
                                    muon_t [NumMuSorted-1:0] mu, tau_t [NumTauSorted-1:0] tau);
    logic valid;
    logic [CondThrW-1:0] et;
    logic [EtaQW-1:0] eta;
    logic sel_ok;
    valid = 1'b0;
    et = '0;
    eta = '0;
    sel_ok = 1'b0;
    unique case (obj)
      ObjEg: begin
        if (i < NumEgSorted) begin
          valid = eg[i].cand.valid;
          et = CondThrW'(eg[i].cand.et);
          eta = EtaQW'(eg[i].cand.eta);
          sel_ok = cuts.sel[3'(eg[i].cat)] && (eg[i].trk_iso || !cuts.sel[3]);
        end
      end
      ObjJet: begin
        if (i < NumJetSorted) begin
          valid = jet[i].valid;
          et = CondThrW'(jet[i].et);
          eta = EtaQW'(jet[i].eta);
          sel_ok = 1'b1;
        end
      end
      ObjMu: begin
        if (i < NumMuSorted) begin
          valid = mu[i].valid;
          et = CondThrW'(mu[i].pt);
          eta = mu[i].eta;
          sel_ok = (mu[i].quality >= cuts.sel[3:0]) && (mu[i].iso || !cuts.sel[4]);
        end
      end
      ObjTau: begin
        if (i < NumTauSorted) begin
          valid = tau[i].valid;
          et = CondThrW'(tau[i].et);
          eta = EtaQW'(tau[i].eta);
          sel_ok = tau[i].iso || !cuts.sel[0];
        end
      end
      default: ;
    endcase
    return valid && sel_ok && (et >= cuts.thr) && (eta >= cuts.eta_min) && (eta <= cuts.eta_max);
  endfunction

  // condition word, with the list selects copied per object slot and pair slot
  logic word_valid_q;
  logic [TblRowIdxW-1:0] word_row_q;
  cond_type_e word_kind_q;
  logic [MinCountW-1:0] word_min_count_q;
  cuts_t cuts_a_q;
  cuts_t cuts_b_q;
  windows_t windows_q;
  cond_obj_e [NumObjSlots-1:0] obj_a_q;
  cond_obj_e [NumLead-1:0] obj_b_q;
  pair_class_e [NumPairSlots-1:0] class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_row_q <= '0;
      word_kind_q <= CondFalse;
      word_min_count_q <= '0;
      cuts_a_q <= '0;
      cuts_b_q <= '0;
      windows_q <= '0;
      obj_a_q <= {NumObjSlots{ObjNone}};
      obj_b_q <= {NumLead{ObjNone}};
      class_q <= {NumPairSlots{PairNone}};
    end else begin
      word_valid_q <= word_valid_i;
      word_kind_q <= word_i.kind;
      word_min_count_q <= word_i.min_count;
      cuts_a_q <= '{
          thr: word_i.thr,
          eta_min: word_i.eta_min,
          eta_max: word_i.eta_max,
          sel: word_i.sel
      };
      cuts_b_q <= '{
          thr: word_i.thr_b,
          eta_min: word_i.eta_min_b,
          eta_max: word_i.eta_max_b,
          sel: word_i.sel_b
      };
      windows_q <= '{
          deta_en: word_i.deta_en,
          dphi_en: word_i.dphi_en,
          m2_en: word_i.m2_en,
          deta_min: word_i.deta_min,
          deta_max: word_i.deta_max,
          dphi_min: word_i.dphi_min,
          dphi_max: word_i.dphi_max,
          m2_min: word_i.m2_min,
          m2_max: word_i.m2_max
      };
      obj_a_q <= {NumObjSlots{word_i.obj}};
      obj_b_q <= {NumLead{word_i.obj_b}};
      class_q <= {NumPairSlots{pair_class(word_i.kind, word_i.obj, word_i.obj_b)}};
      if (word_valid_i) begin
        word_row_q <= word_row_i;
      end
    end
  end

  // objects against the cuts of both legs
  logic [NumObjSlots-1:0] pass_d;
  logic [NumLead-1:0] pass_b_d;

  // taus form no pairs, so list B is never given them
  always_comb begin
    for (int i = 0; i < NumObjSlots; i++) begin
      pass_d[i] = leg_pass(obj_a_q[i], cuts_a_q, i, eg_i, jet_i, mu_i, tau_i);
    end
    for (int i = 0; i < NumLead; i++) begin
      pass_b_d[i] = leg_pass(obj_b_q[i], cuts_b_q, i, eg_i, jet_i, mu_i, '0);
    end
  end

  // pair windows, one kinematics select per pair slot. A slot without a pair class
  // never passes, because list A still passes taus for the object count and open
  // windows would let them through as a pair.
  logic [NumPairSlots-1:0] win_d;

  always_comb begin
    for (int s = 0; s < NumPairSlots; s++) begin
      pair_kin_t kin;
      logic deta_ok;
      logic dphi_ok;
      logic m2_ok;
      kin = '0;
      unique case (class_q[s])
        PairEgEg:   if (s < NumSamePairs) kin = pair_i.eg_eg[s];
        PairJetJet: if (s < NumSamePairs) kin = pair_i.jet_jet[s];
        PairMuMu:   if (s < NumSamePairs) kin = pair_i.mu_mu[s];
        PairEgJet:  kin = pair_i.eg_jet[s];
        PairEgMu:   kin = pair_i.eg_mu[s];
        PairJetMu:  kin = pair_i.jet_mu[s];
        default:    ;
      endcase
      deta_ok = !windows_q.deta_en ||
          ((kin.deta >= windows_q.deta_min) && (kin.deta <= windows_q.deta_max));
      dphi_ok = !windows_q.dphi_en ||
          ((kin.dphi >= windows_q.dphi_min) && (kin.dphi <= windows_q.dphi_max));
      m2_ok = !windows_q.m2_en || ((kin.m2 >= windows_q.m2_min) && (kin.m2 <= windows_q.m2_max));
      win_d[s] = (class_q[s] != PairNone) && deta_ok && dphi_ok && m2_ok;
    end
  end

  logic pass_valid_q;
  logic [TblRowIdxW-1:0] pass_row_q;
  logic [NumObjSlots-1:0] pass_q;
  logic [NumLead-1:0] pass_b_q;
  logic [NumPairSlots-1:0] win_q;
  cond_type_e kind_q;
  logic [MinCountW-1:0] min_count_q;
  logic sum_bit_q;
  logic score_q;
  logic same_q;
  logic swap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= 1'b0;
      pass_row_q <= '0;
      pass_q <= '0;
      pass_b_q <= '0;
      win_q <= '0;
      kind_q <= CondFalse;
      min_count_q <= '0;
      sum_bit_q <= 1'b0;
      score_q <= 1'b0;
      same_q <= 1'b0;
      swap_q <= 1'b0;
    end else begin
      pass_valid_q <= word_valid_q;
      if (word_valid_q) begin
        pass_row_q <= word_row_q;
        pass_q <= pass_d;
        pass_b_q <= pass_b_d;
        win_q <= win_d;
        kind_q <= word_kind_q;
        min_count_q <= word_min_count_q;
        sum_bit_q <= sum_bits_i[{cuts_a_q.thr[2:0], obj_a_q[0][1:0]}];
        score_q <= score_i >= signed'(cuts_a_q.thr);
        same_q <= (obj_a_q[0] == obj_b_q[0]);
        swap_q <= (obj_a_q[0] > obj_b_q[0]);
      end
    end
  end

  // count, pairs and type
  logic [MinCountW-1:0] count;
  logic [NumPairSlots-1:0] legs;
  logic pair_hit;
  logic cond_d;

  always_comb begin
    count = '0;
    for (int i = 0; i < NumObjSlots; i++) begin
      count += MinCountW'(pass_q[i]);
    end
  end

  logic [NumLead-1:0] pass_a;

  assign pass_a = pass_q[NumLead-1:0];

  // a same-list pair passes with either object on either leg
  always_comb begin
    for (int s = 0; s < NumPairSlots; s++) begin
      logic [1:0] i;
      logic [1:0] j;
      if (same_q) begin
        i = 2'(same_first(s % NumSamePairs));
        j = 2'(same_second(s % NumSamePairs));
        legs[s] = (s < NumSamePairs) && ((pass_a[i] && pass_b_q[j]) || (pass_a[j] && pass_b_q[i]));
      end else begin
        i = 2'(s / NumLead);
        j = 2'(s % NumLead);
        legs[s] = swap_q ? (pass_b_q[i] && pass_a[j]) : (pass_a[i] && pass_b_q[j]);
      end
    end
    pair_hit = |(legs & win_q);
  end

  always_comb begin
    unique case (kind_q)
      CondCount:  cond_d = (count >= min_count_q);
      CondSumBit: cond_d = sum_bit_q;
      CondTrue:   cond_d = 1'b1;
      CondPair:   cond_d = pair_hit;
      CondScore:  cond_d = score_q;
      default:    cond_d = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_o <= '0;
    end else if (pass_valid_q) begin
      for (int c = 0; c < Copies; c++) begin
        cond_o[c][pass_row_q] <= cond_d;
      end
    end
  end

  `EUL_ASSERT(RowsInOrder,
              word_valid_q && word_valid_i |-> word_row_i == word_row_q + TblRowIdxW'(1))
  `EUL_ASSERT(ClassCopies, class_q == {NumPairSlots{class_q[0]}})

endmodule
