`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_tau
  import eul_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     seed_valid_i,
    input logic     [NumStCols-1:0] seed_i,
    input st_vec_t                  st_i,
    input tau_row_t                 row_i
);

  localparam int unsigned LastCol = NumStCols - 1;

  logic [TausPerRow-1:0] isolated;
  logic [TausPerRow-1:0] not_isolated;

  always_comb begin
    for (int m = 0; m < TausPerRow; m++) begin
      isolated[m]     = row_i.hdr.valid && row_i.tau[m].valid && row_i.tau[m].iso;
      not_isolated[m] = row_i.hdr.valid && row_i.tau[m].valid && !row_i.tau[m].iso;
    end
  end

  `EUL_COVER(TauIsolated, |isolated)
  `EUL_COVER(TauNotIsolated, |not_isolated)

  // column 31 is the earlier of the two, so it takes the tie
  `EUL_COVER(TauSeamTie, seed_valid_i && seed_i[LastCol] && (st_i[LastCol] == st_i[0]))

endmodule

// verilator coverage_off
module eul_cover_tau_list
  import eul_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input tau_list_t list_i
);

  logic full;
  logic tie;

  always_comb begin
    full = list_i.valid;
    tie  = 1'b0;
    for (int k = 0; k < NumTauSorted; k++) begin
      full &= list_i.tau[k].valid;
    end
    for (int k = 1; k < NumTauSorted; k++) begin
      tie |= (list_i.tau[k].et == list_i.tau[k-1].et);
    end
  end

  `EUL_COVER(TauListFullTie, full && tie)

endmodule

bind eul_tau eul_cover_tau u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .seed_valid_i(ctl_q[0].hdr.valid),
    .seed_i      (seed1_q),
    .st_i        (cur1_q),
    .row_i       (row_o)
);

bind eul_top eul_cover_tau_list u_cover_tau (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .list_i(tau_list)
);
