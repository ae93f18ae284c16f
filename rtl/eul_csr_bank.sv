`include "eul_assert.svh"

module eul_csr_bank
  import eul_pkg::*;
  import eul_csr_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               we_i,
    input  bank_word_t         word_i,
    input  logic        [31:0] wdata_i,
    input  logic        [31:0] wmask_i,
    input  logic               copy_i,
    input  bank_words_t        copy_words_i,
    output bank_words_t        words_o,
    output logic        [31:0] rdata_o,
    output cal_cfg_t           cal_cfg_o,
    output egc_cfg_t           egc_cfg_o,
    output jet_cfg_t           jet_cfg_o,
    output sum_cfg_t           sum_cfg_o,
    output trk_cfg_t           trk_cfg_o,
    output muo_cfg_t           muo_cfg_o,
    output tau_cfg_t           tau_cfg_o,
    output gdl_cfg_t           gdl_cfg_o,
    output tcs_cfg_t           tcs_cfg_o
);

  // storage of the implemented bits only, packed from bit 0 up; the other bits read 0
  for (genvar w = 0; w < NumBankWords; w++) begin : gen_word
    localparam logic [31:0] Mask = bank_mask(w);
    localparam int unsigned Bits = $countones(Mask);
    localparam logic [31:0][4:0] Pos = bank_bits(Mask);

    if (Bits == 0) begin : g_unmapped
      assign words_o[w] = '0;
    end else begin : g_stored
      localparam logic [Bits-1:0] Reset = Bits'(bank_pack(bank_reset(w), Mask));

      logic [Bits-1:0] copy_bits;
      logic [Bits-1:0] wdata;
      logic [Bits-1:0] wmask;
      logic [Bits-1:0] bits_q;
      logic [31:0] word;

      always_comb begin
        word = '0;
        for (int k = 0; k < Bits; k++) begin
          copy_bits[k] = copy_words_i[w][Pos[k]];
          wdata[k] = wdata_i[Pos[k]];
          wmask[k] = wmask_i[Pos[k]];
          word[Pos[k]] = bits_q[k];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bits_q <= Reset;
        end else if (copy_i) begin
          bits_q <= copy_bits;
        end else if (we_i && word_i == bank_word_t'(w)) begin
          bits_q <= (bits_q & ~wmask) | (wdata & wmask);
        end
      end

      assign words_o[w] = word;
    end
  end

  assign rdata_o = words_o[word_i];

  // fields
  always_comb begin
    cal_cfg_o.occ_thr = words_o[WordCalOccThr][7:0];
    for (int r = 0; r < NumRings; r++) begin
      cal_cfg_o.em_gain[r]  = words_o[WordCalGain+r][7:0];
      cal_cfg_o.had_gain[r] = words_o[WordCalGain+r][15:8];
    end

    egc_cfg_o.seed_thr = words_o[WordEgcSeedThr][TowerEtW-1:0];
    egc_cfg_o.had_frac = words_o[WordEgcCuts][7:0];
    egc_cfg_o.iso_frac = words_o[WordEgcCuts][15:8];

    jet_cfg_o.jet_thr  = words_o[WordJetThr][JetEtW-1:0];
    for (int q = 0; q < NumPuDensity; q++) begin
      for (int b = 0; b < 4; b++) begin
        jet_cfg_o.pu_density[4*q+b] = words_o[WordJetPuDensity+q][8*b+:8];
      end
    end

    sum_cfg_o.ht_jet_thr = words_o[WordSumHtJetThr][JetEtW-1:0];
    for (int t = 0; t < NumSumThr; t++) begin
      sum_cfg_o.et_thr[t]   = words_o[WordSumEtThr+t];
      sum_cfg_o.ht_thr[t]   = words_o[WordSumHtThr+t];
      sum_cfg_o.met2_thr[t] = words_o[WordSumMet2Thr+t];
      sum_cfg_o.mht2_thr[t] = words_o[WordSumMht2Thr+t];
    end

    trk_cfg_o.deta        = words_o[WordTrkWindow][EtaQW-1:0];
    trk_cfg_o.dphi        = words_o[WordTrkWindow][8+:PhiQW];
    trk_cfg_o.qmin        = words_o[WordTrkWindow][16+:TrkQualW];
    trk_cfg_o.ratio_lo    = words_o[WordTrkRatio][7:0];
    trk_cfg_o.ratio_hi    = words_o[WordTrkRatio][15:8];

    trk_cfg_o.vtx_pt_max  = words_o[WordTrkVtx][TrkPtW-1:0];
    trk_cfg_o.vtx_qmin    = words_o[WordTrkVtx][16+:TrkQualW];
    trk_cfg_o.vtx_dz      = words_o[WordTrkVtx][24+:ZBinW];
    trk_cfg_o.assoc_match = words_o[WordTrkVtx][30];
    trk_cfg_o.assoc_iso   = words_o[WordTrkVtx][31];

    trk_cfg_o.iso_deta    = words_o[WordTrkIso][EtaQW-1:0];
    trk_cfg_o.iso_dphi    = words_o[WordTrkIso][8+:PhiQW];
    trk_cfg_o.iso_qmin    = words_o[WordTrkIso][16+:TrkQualW];
    trk_cfg_o.iso_frac    = words_o[WordTrkIso][31:24];

    for (int t = 0; t < NumMuoPtThr; t++) begin
      muo_cfg_o.pt_thr[t] = words_o[WordMuoPtThr+t][MuPtW-1:0];
    end
    muo_cfg_o.dup_deta  = words_o[WordMuoDup][EtaQW-1:0];
    muo_cfg_o.dup_dphi  = words_o[WordMuoDup][8+:PhiQW];
    muo_cfg_o.iso_thr   = words_o[WordMuoIsoThr][15:0];

    tau_cfg_o.seed_thr  = words_o[WordTauSeedThr][StEtW-1:0];
    tau_cfg_o.iso_frac  = words_o[WordTauIsoFrac][7:0];

    gdl_cfg_o.algo_mask = {words_o[WordGdlMask+1], words_o[WordGdlMask]};

    for (int r = 0; r < NumRules; r++) begin
      tcs_cfg_o.rule[r].window = words_o[WordTcsRule+r][8:0];
      tcs_cfg_o.rule[r].count  = words_o[WordTcsRule+r][23:16];
    end
  end

  `EUL_ASSERT(NoWriteDuringCopy, copy_i |-> !we_i)
  `EUL_ASSERT(WriteMapped, we_i |-> bank_mask(32'(word_i)) != '0)

endmodule
