package eul_gdl_pkg;

  import eul_pkg::*;

  localparam int unsigned CondIdxW = $clog2(NumConds);
  localparam int unsigned AlgosPerRow = 8;
  localparam int unsigned TblRows = 8;
  localparam int unsigned TblRowW = 1024;
  localparam int unsigned TblRowIdxW = $clog2(TblRows);
  localparam int unsigned TblColW = $clog2(TblRowW / 32);
  localparam int unsigned MinCountW = 4;
  localparam int unsigned CondThrW = 16;
  localparam int unsigned TruthW = 32;

  // condition types, 4 to 7 are held for pair conditions
  typedef enum logic [2:0] {
    CondFalse  = 3'd0,
    CondCount  = 3'd1,
    CondSumBit = 3'd2,
    CondTrue   = 3'd3,
    CondPair4  = 3'd4,
    CondPair5  = 3'd5,
    CondPair6  = 3'd6,
    CondPair7  = 3'd7
  } cond_type_e;

  typedef enum logic [1:0] {
    ObjEg   = 2'd0,
    ObjJet  = 2'd1,
    ObjMu   = 2'd2,
    ObjNone = 2'd3
  } cond_obj_e;

  // the sum bit index shares bits [7:3] with obj and the low threshold bits
  typedef struct packed {
    logic [16:0] reserved;
    logic [MinCountW-1:0] min_count;
    logic [7:0] sel;
    logic [EtaQW-1:0] eta_max;
    logic [EtaQW-1:0] eta_min;
    logic [CondThrW-1:0] thr;
    cond_obj_e obj;
    cond_type_e kind;
  } cond_word_t;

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

  // writable bits of each 32-bit table word
  localparam logic [31:0] CondMaskLo = 32'hFFFF_FFFF;
  localparam logic [31:0] CondMaskHi = 32'h0000_7FFF;
  localparam logic [31:0] AlgoMaskSel = 32'h7F7F_7F7F;
  localparam logic [31:0] AlgoMaskVeto = 32'h0000_007F;
  localparam logic [31:0] AlgoMaskTruth = 32'hFFFF_FFFF;
  localparam logic [31:0] AlgoMaskScale = 32'h00FF_FFFF;

endpackage
