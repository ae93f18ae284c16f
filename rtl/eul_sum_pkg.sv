package eul_sum_pkg;

  import eul_pkg::*;

  localparam int unsigned DotOpW = 16;
  localparam int unsigned SatW = SumHtW + 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
  } step_t;

  // magnitude of sat16(x >>> 4), 0 to 32768
  function automatic logic [DotOpW-1:0] sat_mag(input logic signed [SatW-1:0] x);
    logic signed [SatW-1:0] y;
    y = x >>> 4;
    if (y > signed'(SatW'(32767))) begin
      return DotOpW'(32767);
    end else if (y < signed'(-SatW'(32768))) begin
      return DotOpW'(32768);
    end else if (y < 0) begin
      return DotOpW'(-y);
    end
    return DotOpW'(y);
  endfunction

endpackage
