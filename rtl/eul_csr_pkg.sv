package eul_csr_pkg;

  import eul_pkg::*;

  localparam logic [31:0] IdValue = 32'h4555_4C31;

  // bank registers, one word per 4-byte offset from 0x000 to 0x1C4
  localparam int unsigned NumBankWords = 114;
  localparam int unsigned BankWordW = $clog2(NumBankWords);

  typedef logic [NumBankWords-1:0][31:0] bank_words_t;
  typedef logic [BankWordW-1:0] bank_word_t;

  // word offsets of the bank registers
  localparam int unsigned WordCalOccThr = 'h000 / 4;
  localparam int unsigned WordCalGain = 'h004 / 4;
  localparam int unsigned WordEgcSeedThr = 'h060 / 4;
  localparam int unsigned WordEgcCuts = 'h064 / 4;
  localparam int unsigned WordJetThr = 'h080 / 4;
  localparam int unsigned WordJetPuDensity = 'h084 / 4;
  localparam int unsigned WordSumHtJetThr = 'h0A0 / 4;
  localparam int unsigned WordSumEtThr = 'h0C0 / 4;
  localparam int unsigned WordSumHtThr = 'h0E0 / 4;
  localparam int unsigned WordSumMet2Thr = 'h100 / 4;
  localparam int unsigned WordSumMht2Thr = 'h120 / 4;
  localparam int unsigned WordTrkWindow = 'h140 / 4;
  localparam int unsigned WordTrkRatio = 'h144 / 4;
  localparam int unsigned WordTrkVtx = 'h148 / 4;
  localparam int unsigned WordTrkIso = 'h14C / 4;
  localparam int unsigned WordMuoPtThr = 'h160 / 4;
  localparam int unsigned WordMuoDup = 'h170 / 4;
  localparam int unsigned WordMuoIsoThr = 'h174 / 4;
  localparam int unsigned WordGdlMask = 'h180 / 4;
  localparam int unsigned WordTcsRule = 'h1A0 / 4;
  localparam int unsigned WordTauSeedThr = 'h1C0 / 4;
  localparam int unsigned WordTauIsoFrac = 'h1C4 / 4;

  localparam int unsigned NumPuDensity = 4;
  localparam int unsigned NumSumThr = 8;
  localparam int unsigned NumMuoPtThr = 4;
  localparam int unsigned NumGdlMask = 2;

  // implemented bits of a bank word, zero for an unmapped offset
  function automatic logic [31:0] bank_mask(int unsigned word);
    if (word == WordCalOccThr) return 32'h0000_00FF;
    if (word >= WordCalGain && word < WordCalGain + NumRings) return 32'h0000_FFFF;
    if (word == WordEgcSeedThr) return 32'h0000_03FF;
    if (word == WordEgcCuts) return 32'h0000_FFFF;
    if (word == WordJetThr) return 32'h0000_FFFF;
    if (word >= WordJetPuDensity && word < WordJetPuDensity + NumPuDensity) return 32'hFFFF_FFFF;
    if (word == WordSumHtJetThr) return 32'h0000_FFFF;
    if (word >= WordSumEtThr && word < WordSumMht2Thr + NumSumThr) return 32'hFFFF_FFFF;
    if (word == WordTrkWindow) return 32'h0003_FF7F;
    if (word == WordTrkRatio) return 32'h0000_FFFF;
    if (word == WordTrkVtx) return 32'hDF03_03FF;
    if (word == WordTrkIso) return 32'hFF03_FF7F;
    if (word >= WordMuoPtThr && word < WordMuoPtThr + NumMuoPtThr) return 32'h0000_01FF;
    if (word == WordMuoDup) return 32'h0000_FF7F;
    if (word == WordMuoIsoThr) return 32'h0000_FFFF;
    if (word >= WordGdlMask && word < WordGdlMask + NumGdlMask) return 32'hFFFF_FFFF;
    if (word >= WordTcsRule && word < WordTcsRule + NumRules) return 32'h00FF_01FF;
    if (word == WordTauSeedThr) return 32'h0000_1FFF;
    if (word == WordTauIsoFrac) return 32'h0000_00FF;
    return 32'h0000_0000;
  endfunction

  function automatic logic [31:0] bank_reset(int unsigned word);
    if (word == WordCalOccThr) return 32'd4;
    if (word >= WordCalGain && word < WordCalGain + NumRings) return 32'h0000_4040;
    if (word == WordEgcSeedThr) return 32'd8;
    if (word == WordEgcCuts) return 32'h0000_1008;
    if (word == WordJetThr) return 32'd16;
    if (word == WordSumHtJetThr) return 32'd16;
    if (word >= WordSumEtThr && word < WordSumMht2Thr + NumSumThr) return 32'hFFFF_FFFF;
    if (word == WordTrkWindow) return 32'h0000_0404;
    if (word == WordTrkRatio) return 32'h0000_2008;
    if (word == WordTrkVtx) return 32'h0200_03FF;
    if (word == WordTrkIso) return 32'h1000_0808;
    if (word >= WordMuoPtThr && word < WordMuoPtThr + NumMuoPtThr) return 32'h0000_01FF;
    if (word == WordMuoDup) return 32'h0000_0202;
    if (word == WordMuoIsoThr) return 32'd64;
    if (word == WordTauSeedThr) return 32'd16;
    if (word == WordTauIsoFrac) return 32'd16;
    return 32'h0000_0000;
  endfunction

  function automatic logic [NumBankWords-1:0] mapped_words();
    logic [NumBankWords-1:0] mapped;
    for (int w = 0; w < NumBankWords; w++) begin
      mapped[w] = bank_mask(w) != '0;
    end
    return mapped;
  endfunction

  localparam logic [NumBankWords-1:0] BankMapped = mapped_words();

  // the swap: pending from the SWAP write to the end of the copy
  typedef enum logic [1:0] {
    SwapIdle,
    SwapApply,
    SwapDrain,
    SwapCopy
  } swap_state_e;

  // request targets of the shared request path
  localparam int unsigned ReqCalTbl = 0;
  localparam int unsigned ReqGdlTbl = 1;
  localparam int unsigned ReqBdtTbl = 2;
  localparam int unsigned ReqRate = 3;
  localparam int unsigned ReqSpy = 4;
  localparam int unsigned NumReqTargets = 5;

  // positions of the implemented bits of a word, from bit 0 up
  function automatic logic [31:0][4:0] bank_bits(logic [31:0] mask);
    logic [31:0][4:0] pos;
    int unsigned k;
    pos = '0;
    k   = 0;
    for (int b = 0; b < 32; b++) begin
      if (mask[b]) begin
        pos[k] = 5'(b);
        k++;
      end
    end
    return pos;
  endfunction

  // the implemented bits of a word packed from bit 0 up, for the reset values
  function automatic logic [31:0] bank_pack(logic [31:0] word, logic [31:0] mask);
    logic [31:0] bits;
    logic [31:0][4:0] pos;
    bits = '0;
    pos  = bank_bits(mask);
    for (int k = 0; k < $countones(mask); k++) begin
      bits[k] = word[pos[k]];
    end
    return bits;
  endfunction

  // global registers
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrEvents = 12'h00C;
  localparam logic [11:0] AddrXing = 12'h010;
  localparam logic [11:0] AddrOrbit = 12'h014;
  localparam logic [11:0] AddrEventCnt = 12'h018;
  localparam logic [11:0] AddrDeadCnt = 12'h01C;
  localparam logic [11:0] AddrLaneEn = 12'h020;
  localparam logic [11:0] AddrLaneLock = 12'h030;
  localparam logic [11:0] AddrLaneErr = 12'h040;
  localparam logic [11:0] AddrLaneMask = 12'h050;
  localparam logic [11:0] AddrLaneStat = 12'h100;
  localparam logic [11:0] AddrSpyCtrl = 12'h300;
  localparam logic [11:0] AddrSpyStatus = 12'h304;
  localparam logic [11:0] AddrSpyStart = 12'h308;
  localparam logic [11:0] AddrSpyCount = 12'h30C;
  localparam logic [11:0] AddrSpyMode = 12'h310;
  localparam logic [11:0] AddrSpyRow = 12'h31C;
  localparam int unsigned NumLaneWords = (NumLanes + 31) / 32;
  localparam logic [SpyCountW-1:0] SpyCountReset = SpyCountW'(SpyXings);

  // address map regions, paddr[15:12]
  localparam logic [3:0] PageGlobal = 4'h0;
  localparam logic [3:0] PageShadow = 4'h1;
  localparam logic [3:0] PageActive = 4'h2;
  localparam logic [3:0] PageRate = 4'h8;
  localparam logic [3:0] PageSpy = 4'h9;

  // tables, word ranges relative to the owner's base; the tree tables share the
  // base of the decision tables
  localparam logic [15:0] CalTblBase = 16'h4000;
  localparam logic [15:0] GdlTblBase = 16'h6000;
  localparam int unsigned CalMaskWord0 = 'h000;
  localparam int unsigned CalMaskWords = 80;
  localparam int unsigned CalPuWord0 = 'h200;
  localparam int unsigned CalPuWords = 320;
  localparam int unsigned GdlCondWord0 = 'h000;
  localparam int unsigned GdlCondWords = 1024;
  localparam int unsigned GdlAlgoWord0 = 'h400;
  localparam int unsigned GdlAlgoWords = 256;
  localparam int unsigned BdtNodeWord0 = 'h500;
  localparam int unsigned BdtNodeWords = 256;
  localparam int unsigned BdtLeafWord0 = 'h600;
  localparam int unsigned BdtLeafWords = 256;

  // rate counters, pre and post of each algorithm
  localparam int unsigned NumRateWords = 2 * NumAlgos;
  localparam int unsigned RateWordW = $clog2(NumRateWords);

  // spy buffer window, word ranges within its page for the selected row (two words
  // a lane) and the status entries (four words a crossing)
  localparam int unsigned SpyRowWord0 = 'h000;
  localparam int unsigned SpyRowWords = 2 * NumLanes;
  localparam int unsigned SpyPartWord0 = 'h100;
  localparam int unsigned SpyPartWords = 4 * SpyXings;

endpackage
