package eul_pkg;

  // grid
  localparam int unsigned NumRings = 20;
  localparam int unsigned NumCols = 64;
  localparam int unsigned NumRows = 10;
  localparam int unsigned NumStCols = 32;
  localparam int unsigned CyclesPerXing = 10;

  // lanes
  localparam int unsigned NumCalLanes = 64;
  localparam int unsigned NumTrkLanes = 8;
  localparam int unsigned NumMuoLanes = 4;
  localparam int unsigned NumLanes = NumCalLanes + NumTrkLanes + NumMuoLanes;
  localparam int unsigned TrkLane0 = NumCalLanes;
  localparam int unsigned MuoLane0 = NumCalLanes + NumTrkLanes;
  localparam int unsigned PayloadW = 32;
  localparam int unsigned SideW = 3;
  localparam int unsigned LaneWordW = PayloadW + SideW;
  localparam int unsigned FrameWords = 10;
  localparam int unsigned MaxSkew = 12;
  localparam int unsigned LaneBufDepth = 16;
  localparam int unsigned LaneErrCntW = 16;

  // side bits of a frame, S[3k+2:3k] in word k
  localparam int unsigned SideStartBit = 0;
  localparam int unsigned SideXnumLsb = 1;
  localparam int unsigned SideReservedBit = 13;
  localparam int unsigned SideCrcLsb = 14;
  localparam logic [15:0] CrcPoly = 16'h1021;
  localparam logic [15:0] CrcInit = 16'hFFFF;

  // objects
  localparam int unsigned NumTracks = NumTrkLanes * FrameWords;
  localparam int unsigned NumMuons = 16;
  localparam int unsigned MuonsPerLane = 4;
  localparam int unsigned EgPerRow = 32;
  localparam int unsigned JetsPerRow = 16;
  localparam int unsigned NumEgSorted = 12;
  localparam int unsigned NumJetSorted = 12;
  localparam int unsigned NumMuSorted = 8;
  localparam int unsigned TausPerRow = 16;
  localparam int unsigned NumTauSorted = 8;

  // widths
  localparam int unsigned XnumW = 12;
  localparam int unsigned RowW = 4;
  localparam int unsigned TowerEtW = 10;
  localparam int unsigned OccW = 7;
  localparam int unsigned StEtW = 13;
  localparam int unsigned EgEtW = 12;
  localparam int unsigned JetEtW = 16;
  localparam int unsigned TauEtW = StEtW + 1;
  localparam int unsigned EtCodeW = 8;
  localparam int unsigned LinEtW = 10;
  localparam int unsigned TrkPtW = LinEtW;
  localparam int unsigned TrkQualW = 2;
  localparam int unsigned ZBinW = 5;
  localparam int unsigned NumZBins = 32;
  localparam int unsigned MuPtW = 9;
  localparam int unsigned EtaQW = 7;
  localparam int unsigned PhiQW = 8;
  localparam int unsigned ColEtW = 16;
  localparam int unsigned SumEtW = 22;
  localparam int unsigned SumHtW = 24;
  localparam int unsigned SumExW = 23;

  // decision
  localparam int unsigned NumConds = 128;
  localparam int unsigned NumEngines = 16;
  localparam int unsigned CondsPerEngine = NumConds / NumEngines;
  localparam int unsigned NumAlgos = 64;
  localparam int unsigned NumRules = 4;
  localparam int unsigned PrescaleW = 24;

  // boosted-tree score
  localparam int unsigned NumTrees = 16;
  localparam int unsigned TreeLanes = 2;
  localparam int unsigned TreeDepth = 4;
  localparam int unsigned TreeNodes = (1 << TreeDepth) - 1;
  localparam int unsigned TreeLeaves = 1 << TreeDepth;
  localparam int unsigned FeatIdxW = 6;
  localparam int unsigned FeatW = 16;
  localparam int unsigned NumFeatures = 48;
  localparam int unsigned FeatEntries = 4;
  localparam int unsigned LeafW = 12;
  localparam int unsigned ScoreW = 16;

  // spy and playback buffer
  localparam int unsigned SpyRows = 128;
  localparam int unsigned SpyXings = 12;
  localparam int unsigned SpyRowW = $clog2(SpyRows);
  localparam int unsigned SpyCountW = 4;
  localparam int unsigned SpyWordW = 8;

  // readout
  localparam int unsigned RecordBeats = 29;
  localparam int unsigned NumRecords = 8;
  localparam int unsigned BusyRecords = 6;
  localparam int unsigned NumSlots = 12;
  localparam int unsigned AxiDataW = 64;

  // schedule: cycle after the strobe of crossing n at which each result
  // leaves its producer's output register (row k of a row stream at +k)
  localparam int unsigned TLnkRead = 14;
  localparam int unsigned TLnkRow = 16;
  localparam int unsigned TLaneErr = 25;
  localparam int unsigned TCalRow = 23;
  localparam int unsigned TStRow = 25;
  localparam int unsigned TTauRow = 32;
  localparam int unsigned TEgcRow = 33;
  localparam int unsigned TJetRow = 37;
  localparam int unsigned TMuoSet = 38;
  localparam int unsigned TMuSorted = 46;
  localparam int unsigned TEgSorted = 55;
  localparam int unsigned TTauSorted = 55;
  localparam int unsigned TJetSorted = 60;
  localparam int unsigned TSums = 62;
  localparam int unsigned TEgCat = 71;
  localparam int unsigned TScore = 71;
  localparam int unsigned TVector = 72;
  localparam int unsigned TAlgo = 88;
  localparam int unsigned L1aLatency = 96;

  // apb
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned TblAddrW = 11;

  typedef logic [LaneWordW-1:0] lane_word_t;
  typedef logic [PayloadW-1:0] payload_t;
  typedef logic [XnumW-1:0] xnum_t;
  typedef logic [RowW-1:0] row_t;

  typedef struct packed {
    xnum_t xnum;
    logic  first;
    logic  bank;
    logic  trig_en;
  } tag_t;

  // one crossing start per strobe, made by eul_tcs
  typedef struct packed {
    logic start;
    logic resync;
    tag_t tag;
  } xing_t;

  typedef struct packed {
    logic valid;
    row_t row;
    tag_t tag;
  } row_hdr_t;

  typedef struct packed {
    row_hdr_t hdr;
    payload_t [NumMuoLanes-1:0] muo;
    payload_t [NumTrkLanes-1:0] trk;
    payload_t [NumCalLanes-1:0] cal;
  } lnk_row_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [NumLanes-1:0] err;
  } lane_err_t;

  typedef struct packed {
    logic [3:0] skew;
    logic locked;
    logic masked;
    logic error;
    logic [LaneErrCntW-1:0] err_cnt;
  } lane_status_t;

  typedef struct packed {
    logic [TowerEtW-1:0] had;
    logic [TowerEtW-1:0] em;
  } tower_t;

  // towers of rings 2k (index 0) and 2k+1 (index 1)
  typedef struct packed {
    row_hdr_t hdr;
    logic [1:0][OccW-1:0] occ;
    tower_t [1:0][NumCols-1:0] tower;
  } tower_row_t;

  typedef struct packed {
    row_hdr_t hdr;
    logic [NumStCols-1:0][StEtW-1:0] st;
  } st_row_t;

  typedef struct packed {
    logic valid;
    logic [4:0] eta;
    logic [5:0] phi;
    logic [EgEtW-1:0] et;
  } eg_cand_t;

  typedef struct packed {
    row_hdr_t hdr;
    eg_cand_t [EgPerRow-1:0] cand;
  } eg_row_t;

  typedef enum logic [1:0] {
    EgCatNoTrack = 2'd0,
    EgCatGood = 2'd1,
    EgCatMismatch = 2'd2
  } eg_cat_e;

  typedef struct packed {
    eg_cat_e  cat;
    logic     trk_iso;
    eg_cand_t cand;
  } eg_obj_t;

  // primary vertex of a crossing, bin is z0 + 16 (0 when none is found)
  typedef struct packed {
    logic found;
    logic [ZBinW-1:0] bin;
  } vtx_t;

  function automatic logic [ZBinW-1:0] z_bin(logic [ZBinW-1:0] z0);
    return z0 + ZBinW'(NumZBins / 2);
  endfunction

  typedef struct packed {
    logic valid;
    logic [3:0] eta;
    logic [4:0] phi;
    logic [JetEtW-1:0] et;
  } jet_t;

  typedef struct packed {
    row_hdr_t hdr;
    jet_t [JetsPerRow-1:0] jet;
  } jet_row_t;

  // tau at super-tower row eta and column phi
  typedef struct packed {
    logic valid;
    logic iso;
    logic [RowW-1:0] eta;
    logic [4:0] phi;
    logic [TauEtW-1:0] et;
  } tau_t;

  typedef struct packed {
    row_hdr_t hdr;
    tau_t [TausPerRow-1:0] tau;
  } tau_row_t;

  typedef logic [NumStCols-1:0][StEtW-1:0] st_vec_t;

  // lane payload formats
  typedef struct packed {
    logic valid;
    logic [TrkQualW-1:0] quality;
    logic charge;
    logic [PhiQW-1:0] phi;
    logic [EtaQW-1:0] eta;
    logic [ZBinW-1:0] z0;  // two's complement, -16 to 15
    logic [EtCodeW-1:0] pt_code;
  } track_t;

  typedef struct packed {
    logic valid;
    logic [3:0] quality;
    logic charge;
    logic [PhiQW-1:0] phi;
    logic [EtaQW-1:0] eta;
    logic [10:0] reserved;
  } muon_lo_t;

  typedef struct packed {
    logic [22:0] reserved;
    logic [MuPtW-1:0] pt;
  } muon_hi_t;

  typedef struct packed {
    logic valid;
    logic iso;
    logic [2:0] code;
    logic charge;
    logic [3:0] quality;
    logic [EtaQW-1:0] eta;
    logic [PhiQW-1:0] phi;
    logic [MuPtW-1:0] pt;
  } muon_t;

  typedef struct packed {
    row_hdr_t hdr;
    muon_t [NumMuons-1:0] mu;
  } muon_set_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    eg_cand_t [NumEgSorted-1:0] eg;
  } eg_list_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    vtx_t vtx;
    eg_obj_t [NumEgSorted-1:0] eg;
  } eg_cat_list_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    jet_t [NumJetSorted-1:0] jet;
  } jet_list_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    muon_t [NumMuSorted-1:0] mu;
  } mu_list_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    tau_t [NumTauSorted-1:0] tau;
  } tau_list_t;

  // score of the boosted trees, one per crossing
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic signed [ScoreW-1:0] score;
  } score_t;

  // threshold bits: [7:0] ET, [15:8] HT, [23:16] MET squared, [31:24] MHT squared
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [31:0] bits;
    logic [31:0] mht2;
    logic [31:0] met2;
    logic signed [SumExW-1:0] ey;
    logic signed [SumExW-1:0] ex;
    logic [SumHtW-1:0] ht;
    logic [SumEtW-1:0] et;
  } sums_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    eg_obj_t [NumEgSorted-1:0] eg;
    jet_t [NumJetSorted-1:0] jet;
    muon_t [NumMuSorted-1:0] mu;
    tau_t [NumTauSorted-1:0] tau;
    vtx_t vtx;
    sums_t sums;
    logic signed [ScoreW-1:0] score;
  } tvec_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
    logic final_or;
    logic [NumAlgos-1:0] pre;
    logic [NumAlgos-1:0] post;
    logic [NumAlgos-1:0] pass;
  } algo_res_t;

  typedef struct packed {
    logic valid;
    logic accept;
    tag_t tag;
    logic [31:0] event_num;
    logic [31:0] orbit;
    logic [NumAlgos-1:0] pre;
    logic [NumAlgos-1:0] post;
  } decision_t;

  // configuration, one copy per bank
  typedef struct packed {
    logic [7:0] occ_thr;
    logic [NumRings-1:0][7:0] had_gain;
    logic [NumRings-1:0][7:0] em_gain;
  } cal_cfg_t;

  typedef struct packed {
    logic [TowerEtW-1:0] seed_thr;
    logic [7:0] had_frac;
    logic [7:0] iso_frac;
  } egc_cfg_t;

  typedef struct packed {
    logic [JetEtW-1:0] jet_thr;
    logic [15:0][7:0]  pu_density;
  } jet_cfg_t;

  typedef struct packed {
    logic [JetEtW-1:0] ht_jet_thr;
    logic [7:0][31:0]  et_thr;
    logic [7:0][31:0]  ht_thr;
    logic [7:0][31:0]  met2_thr;
    logic [7:0][31:0]  mht2_thr;
  } sum_cfg_t;

  typedef struct packed {
    logic [EtaQW-1:0] deta;
    logic [PhiQW-1:0] dphi;
    logic [TrkQualW-1:0] qmin;
    logic [7:0] ratio_lo;
    logic [7:0] ratio_hi;
    logic [TrkPtW-1:0] vtx_pt_max;
    logic [TrkQualW-1:0] vtx_qmin;
    logic [ZBinW-1:0] vtx_dz;
    logic assoc_match;
    logic assoc_iso;
    logic [EtaQW-1:0] iso_deta;
    logic [PhiQW-1:0] iso_dphi;
    logic [TrkQualW-1:0] iso_qmin;
    logic [7:0] iso_frac;
  } trk_cfg_t;

  typedef struct packed {
    logic [3:0][MuPtW-1:0] pt_thr;
    logic [EtaQW-1:0] dup_deta;
    logic [PhiQW-1:0] dup_dphi;
    logic [15:0] iso_thr;
  } muo_cfg_t;

  typedef struct packed {
    logic [StEtW-1:0] seed_thr;
    logic [7:0] iso_frac;
  } tau_cfg_t;

  typedef struct packed {logic [NumAlgos-1:0] algo_mask;} gdl_cfg_t;

  typedef struct packed {
    logic [8:0] window;
    logic [7:0] count;
  } rule_t;

  typedef struct packed {rule_t [NumRules-1:0] rule;} tcs_cfg_t;

  // table access from eul_csr to the unit owning the table
  typedef struct packed {
    logic req;
    logic bank;
    logic we;
    logic [TblAddrW-1:0] addr;
    logic [31:0] wdata;
  } tbl_req_t;

  typedef struct packed {
    logic ack;
    logic [31:0] rdata;
  } tbl_rsp_t;

  // spy and playback control from eul_csr; arm and disarm are one-cycle pulses
  typedef enum logic [1:0] {
    SpyIdle    = 2'd0,
    SpyArmed   = 2'd1,
    SpyRunning = 2'd2,
    SpyDone    = 2'd3
  } spy_state_e;

  typedef struct packed {
    logic arm;
    logic disarm;
    xnum_t start;
    logic [SpyCountW-1:0] count;
    logic [NumLanes-1:0] mode;
    logic [SpyRowW-1:0] row;
  } spy_ctrl_t;

  typedef struct packed {
    spy_state_e state;
    logic orbit;
    logic missed;
    logic clearing;
    logic [SpyCountW-1:0] taken;
  } spy_status_t;

  // buffer window access: word 2l+h of the selected row, or word 4i+j of the
  // status entries when part is set
  typedef struct packed {
    logic req;
    logic we;
    logic part;
    logic [SpyWordW-1:0] word;
    logic [31:0] wdata;
  } spy_req_t;

  // control pulses and status gathered by eul_csr
  typedef struct packed {
    logic swap_req;
    logic ps_clear;
    logic cnt_clear;
  } ctrl_t;

  typedef struct packed {
    logic active_bank;
    logic swap_applied;
    logic trig_en;
    logic marker_off_strobe;
    logic resync_off_strobe;
    logic strobe_error;
    xnum_t xnum;
    logic [31:0] orbit;
    logic [31:0] event_cnt;
    logic [31:0] dead_cnt;
  } tcs_status_t;

  // cosine of column centres (k + 1/2) * 2pi/64, k = 0..15, scaled by 2^16
  localparam logic [15:0] ColCos[16] = '{
      16'd65457,
      16'd64827,
      16'd63572,
      16'd61705,
      16'd59244,
      16'd56212,
      16'd52639,
      16'd48559,
      16'd44011,
      16'd39040,
      16'd33692,
      16'd28020,
      16'd22078,
      16'd15924,
      16'd9616,
      16'd3216
  };

  // cosine of jet angles m * 2pi/32, m = 0..8, scaled by 2^15
  localparam logic [15:0] JetCos[9] = '{
      16'd32768,
      16'd32138,
      16'd30274,
      16'd27246,
      16'd23170,
      16'd18205,
      16'd12540,
      16'd6393,
      16'd0
  };

  // compressed-to-linear decode of an 8-bit code (calorimeter towers, track pT):
  // 0-63 x, 64-127 2x-64, 128-191 4x-320, 192-255 8x-1088
  function automatic logic [LinEtW-1:0] code_to_et(logic [EtCodeW-1:0] code);
    logic [1:0] seg;
    logic [5:0] mant;
    logic [LinEtW-1:0] lin;
    seg  = code[7:6];
    mant = code[5:0];
    if (seg == 2'd0) begin
      lin = LinEtW'(mant);
    end else begin
      lin = (LinEtW'({1'b1, mant}) << seg) - LinEtW'(64);
    end
    return lin;
  endfunction

endpackage
