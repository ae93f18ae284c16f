package eul_gdl_pkg;

  import eul_pkg::*;

  localparam int unsigned CondIdxW = $clog2(NumConds);
  localparam int unsigned AlgosPerRow = 8;
  localparam int unsigned TblRows = 8;
  localparam int unsigned TblRowIdxW = $clog2(TblRows);
  localparam int unsigned MinCountW = 4;
  localparam int unsigned CondThrW = 16;
  localparam int unsigned TruthW = 32;
  localparam int unsigned M2W = 32;

  // table words seen through APB
  localparam int unsigned CondWords = 6;
  localparam int unsigned CondWordIdxW = 3;
  localparam int unsigned AlgoWords = 4;
  localparam int unsigned AlgoWordIdxW = 2;

  // condition types, 6 and 7 are reserved and read as false
  typedef enum logic [2:0] {
    CondFalse  = 3'd0,
    CondCount  = 3'd1,
    CondSumBit = 3'd2,
    CondTrue   = 3'd3,
    CondPair   = 3'd4,
    CondScore  = 3'd5,
    CondRes6   = 3'd6,
    CondRes7   = 3'd7
  } cond_type_e;

  // list codes, 5 to 7 are reserved and have no objects
  typedef enum logic [2:0] {
    ObjEg   = 3'd0,
    ObjJet  = 3'd1,
    ObjMu   = 3'd2,
    ObjNone = 3'd3,
    ObjTau  = 3'd4,
    ObjRes5 = 3'd5,
    ObjRes6 = 3'd6,
    ObjRes7 = 3'd7
  } cond_obj_e;

  // condition word as seen through APB, the sum bit index shares bits [7:3]
  // with the low list bits and the low threshold bits
  typedef struct packed {
    logic [M2W-1:0] m2_max;
    logic [M2W-1:0] m2_min;
    logic [1:0] reserved3;
    logic [EtaQW-1:0] deta_max;
    logic [EtaQW-1:0] deta_min;
    logic [PhiQW-1:0] dphi_max;
    logic [PhiQW-1:0] dphi_min;
    logic [1:0] reserved2;
    logic [EtaQW-1:0] eta_max_b;
    logic [EtaQW-1:0] eta_min_b;
    logic [CondThrW-1:0] thr_b;
    logic [7:0] sel_b;
    logic [1:0] reserved1;
    logic obj_b_high;
    logic obj_high;
    logic m2_en;
    logic dphi_en;
    logic deta_en;
    logic [1:0] obj_b_low;
    logic [MinCountW-1:0] min_count;
    logic [7:0] sel;
    logic [EtaQW-1:0] eta_max;
    logic [EtaQW-1:0] eta_min;
    logic [CondThrW-1:0] thr;
    logic [1:0] obj_low;
    cond_type_e kind;
  } cond_word_t;

  // condition word as stored, without the reserved bits
  typedef struct packed {
    logic [M2W-1:0] m2_max;
    logic [M2W-1:0] m2_min;
    logic [EtaQW-1:0] deta_max;
    logic [EtaQW-1:0] deta_min;
    logic [PhiQW-1:0] dphi_max;
    logic [PhiQW-1:0] dphi_min;
    logic [EtaQW-1:0] eta_max_b;
    logic [EtaQW-1:0] eta_min_b;
    logic [CondThrW-1:0] thr_b;
    logic [7:0] sel_b;
    logic m2_en;
    logic dphi_en;
    logic deta_en;
    cond_obj_e obj_b;
    logic [MinCountW-1:0] min_count;
    logic [7:0] sel;
    logic [EtaQW-1:0] eta_max;
    logic [EtaQW-1:0] eta_min;
    logic [CondThrW-1:0] thr;
    cond_obj_e obj;
    cond_type_e kind;
  } cond_store_t;

  typedef struct packed {
    logic [7:0] reserved3;
    logic [PrescaleW-1:0] prescale;
    logic [TruthW-1:0] truth;
    logic [24:0] reserved1;
    logic [CondIdxW-1:0] veto;
    logic reserved0d;
    logic [CondIdxW-1:0] c3;
    logic reserved0c;
    logic [CondIdxW-1:0] c2;
    logic reserved0b;
    logic [CondIdxW-1:0] c1;
    logic reserved0a;
    logic [CondIdxW-1:0] c0;
  } algo_word_t;

  typedef struct packed {
    logic [PrescaleW-1:0] prescale;
    logic [TruthW-1:0] truth;
    logic [CondIdxW-1:0] veto;
    logic [CondIdxW-1:0] c3;
    logic [CondIdxW-1:0] c2;
    logic [CondIdxW-1:0] c1;
    logic [CondIdxW-1:0] c0;
  } algo_store_t;

  localparam int unsigned CondStoreW = $bits(cond_store_t);
  localparam int unsigned AlgoStoreW = $bits(algo_store_t);
  localparam int unsigned CondRowW = NumEngines * CondStoreW;
  localparam int unsigned AlgoRowW = AlgosPerRow * AlgoStoreW;

  function automatic cond_word_t cond_unpack(cond_store_t s);
    cond_word_t w;
    w = '0;
    w.m2_max = s.m2_max;
    w.m2_min = s.m2_min;
    w.deta_max = s.deta_max;
    w.deta_min = s.deta_min;
    w.dphi_max = s.dphi_max;
    w.dphi_min = s.dphi_min;
    w.eta_max_b = s.eta_max_b;
    w.eta_min_b = s.eta_min_b;
    w.thr_b = s.thr_b;
    w.sel_b = s.sel_b;
    w.m2_en = s.m2_en;
    w.dphi_en = s.dphi_en;
    w.deta_en = s.deta_en;
    {w.obj_b_high, w.obj_b_low} = s.obj_b;
    w.min_count = s.min_count;
    w.sel = s.sel;
    w.eta_max = s.eta_max;
    w.eta_min = s.eta_min;
    w.thr = s.thr;
    {w.obj_high, w.obj_low} = s.obj;
    w.kind = s.kind;
    return w;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // reserved bits are not stored
  function automatic cond_store_t cond_pack(cond_word_t w);
    cond_store_t s;
    s.m2_max = w.m2_max;
    s.m2_min = w.m2_min;
    s.deta_max = w.deta_max;
    s.deta_min = w.deta_min;
    s.dphi_max = w.dphi_max;
    s.dphi_min = w.dphi_min;
    s.eta_max_b = w.eta_max_b;
    s.eta_min_b = w.eta_min_b;
    s.thr_b = w.thr_b;
    s.sel_b = w.sel_b;
    s.m2_en = w.m2_en;
    s.dphi_en = w.dphi_en;
    s.deta_en = w.deta_en;
    s.obj_b = cond_obj_e'({w.obj_b_high, w.obj_b_low});
    s.min_count = w.min_count;
    s.sel = w.sel;
    s.eta_max = w.eta_max;
    s.eta_min = w.eta_min;
    s.thr = w.thr;
    s.obj = cond_obj_e'({w.obj_high, w.obj_low});
    s.kind = w.kind;
    return s;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic algo_word_t algo_unpack(algo_store_t s);
    algo_word_t w;
    w = '0;
    w.prescale = s.prescale;
    w.truth = s.truth;
    w.veto = s.veto;
    w.c3 = s.c3;
    w.c2 = s.c2;
    w.c1 = s.c1;
    w.c0 = s.c0;
    return w;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // reserved bits are not stored
  function automatic algo_store_t algo_pack(algo_word_t w);
    algo_store_t s;
    s.prescale = w.prescale;
    s.truth = w.truth;
    s.veto = w.veto;
    s.c3 = w.c3;
    s.c2 = w.c2;
    s.c1 = w.c1;
    s.c0 = w.c0;
    return s;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // cycle after the strobe in which the pair lanes take their first slot
  localparam int unsigned PairStart = TEgSorted + 3;
  localparam int unsigned PairLanes = 7;

  // pair kinematics of one crossing, shared by every engine
  localparam int unsigned NumLead = 4;
  localparam int unsigned NumSamePairs = NumLead * (NumLead - 1) / 2;
  localparam int unsigned NumCrossPairs = NumLead * NumLead;
  localparam int unsigned NumPairSlots = NumCrossPairs;
  localparam int unsigned PairEW = JetEtW;

  typedef struct packed {
    logic [M2W-1:0]   m2;
    logic [PhiQW-1:0] dphi;
    logic [EtaQW-1:0] deta;
  } pair_kin_t;

  // same-list pairs (i, j) with i < j: (0,1) (0,2) (0,3) (1,2) (1,3) (2,3),
  // and cross pairs 4i + j of the lower-coded list's entry i and the other's entry j
  typedef struct packed {
    pair_kin_t [NumCrossPairs-1:0] jet_mu;
    pair_kin_t [NumCrossPairs-1:0] eg_mu;
    pair_kin_t [NumCrossPairs-1:0] eg_jet;
    pair_kin_t [NumSamePairs-1:0]  mu_mu;
    pair_kin_t [NumSamePairs-1:0]  jet_jet;
    pair_kin_t [NumSamePairs-1:0]  eg_eg;
  } pair_set_t;

  localparam int unsigned NumPairs = 3 * NumSamePairs + 3 * NumCrossPairs;

  // pair classes, ordered as the pairs of pair_set_t
  typedef enum logic [2:0] {
    PairEgEg   = 3'd0,
    PairJetJet = 3'd1,
    PairMuMu   = 3'd2,
    PairEgJet  = 3'd3,
    PairEgMu   = 3'd4,
    PairJetMu  = 3'd5,
    PairNone   = 3'd6
  } pair_class_e;

  function automatic int unsigned same_first(int unsigned s);
    return (s < 3) ? 0 : (s < 5) ? 1 : 2;
  endfunction

  function automatic int unsigned same_second(int unsigned s);
    return (s < 3) ? s + 1 : (s < 5) ? s - 1 : 3;
  endfunction

endpackage
