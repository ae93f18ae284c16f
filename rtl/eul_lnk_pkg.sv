package eul_lnk_pkg;

  import eul_pkg::*;

  localparam int unsigned PhaseW = 4;
  localparam int unsigned BufAddrW = $clog2(LaneBufDepth);
  localparam int unsigned NumHist = 3;

  // one crossing as seen by the lane receivers, repeated when its number is
  // that of the crossing before
  typedef struct packed {
    logic valid;
    logic resync;
    logic parity;
    logic repeated;
    tag_t tag;
  } lnk_xing_t;

  // timebase shared by a group of lanes, showing in cycle c the crossings
  // as of cycle c-2, the pin cycle of the word a lane checks in cycle c
  typedef struct packed {
    logic aligned;
    logic marker;
    logic [PhaseW-1:0] phase;
    logic rd0;
    logic drop;
    logic [BufAddrW-1:0] waddr;
    logic [BufAddrW-1:0] rbase;
    lnk_xing_t [NumHist-1:0] xing;
    xnum_t [1:0] xnum_m1;
  } lnk_time_t;

endpackage
