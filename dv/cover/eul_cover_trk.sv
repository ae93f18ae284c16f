`include "eul_assert.svh"

// verilator coverage_off
module eul_cover_trk
  import eul_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        row_valid_i,
    input logic                                        row_first_i,
    input logic     [NumTrkLanes-1:0][NumEgSorted-1:0] flag_i,
    input eg_cand_t [NumEgSorted-1:0]                  list_i
);

  localparam row_t LastRow = row_t'(FrameWords - 1);

  // every track of the row in the window of cluster j
  logic [NumEgSorted-1:0] row_full;

  always_comb begin
    for (int j = 0; j < NumEgSorted; j++) begin
      row_full[j] = 1'b1;
      for (int i = 0; i < NumTrkLanes; i++) begin
        row_full[j] &= flag_i[i][j];
      end
    end
  end

  // full over the rows replayed so far
  row_t row_q;
  logic [NumEgSorted-1:0] full_q;
  logic [NumEgSorted-1:0] cluster_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      full_q <= '0;
      cluster_q <= '0;
    end else if (row_valid_i) begin
      if (row_first_i) begin
        row_q  <= row_t'(1);
        full_q <= row_full;
        for (int j = 0; j < NumEgSorted; j++) begin
          cluster_q[j] <= list_i[j].valid;
        end
      end else begin
        row_q  <= row_q + row_t'(1);
        full_q <= full_q & row_full;
      end
    end
  end

  `EUL_COVER(AllTracksInWindow,
             row_valid_i && !row_first_i && (row_q == LastRow) && |(full_q & row_full & cluster_q))

endmodule

bind eul_trk eul_cover_trk u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .row_valid_i(w_vld_q),
    .row_first_i(w_first_q),
    .flag_i     (w_flag_q),
    .list_i     (eg_list_i.eg)
);
