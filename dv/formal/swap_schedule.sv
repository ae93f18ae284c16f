module swap_schedule #(
    parameter int unsigned RowW = 4,
    parameter int unsigned Rows = 10,
    parameter int unsigned GapW = 4,
    parameter int unsigned OldBankGap = 6
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            row_valid_i,
    input  logic [RowW-1:0] row_i,
    input  logic            swap_i,
    input  logic            copy_i,
    input  logic            access_busy_i,
    input  logic            clear_done_i,
    input  logic            copy_done_i,
    input  logic            old_read_i,
    output logic            init_o,
    output logic            active_o,
    output logic            row_bank_o,
    output logic            crossing_bank_o,
    output logic            prev_valid_o,
    output logic [RowW-1:0] prev_row_o,
    output logic            pend_o,
    output logic            copied_o,
    output logic [GapW-1:0] old_gap_o
);

  localparam logic [RowW-1:0] LastRow = RowW'(Rows - 1);

  logic init_q = 1'b1;

  // rows of a crossing on consecutive cycles with the bank of its row 0
  logic active_q;
  logic crossing_bank_q;
  logic prev_valid_q;
  logic [RowW-1:0] prev_row_q;

  assign row_bank_o = (row_valid_i && row_i == '0) ? active_q : crossing_bank_q;

  // a swap flips the active bank while no table access is under way, and the
  // copy comes once no read of the old bank is left, from eul_csr
  logic pend_q;
  logic copied_q;
  logic [GapW-1:0] old_gap_q;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!init_q && rst_ni) begin
      if (prev_valid_q && prev_row_q != LastRow) begin
        assume (row_valid_i && row_i == prev_row_q + 1'b1);
      end else if (row_valid_i) begin
        assume (row_i == '0);
      end
      if (swap_i) begin
        assume (!pend_q && !access_busy_i && clear_done_i);
      end
      if (copy_i) begin
        assume (pend_q && !copied_q && old_gap_q >= GapW'(OldBankGap) && !old_read_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      crossing_bank_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_row_q <= '0;
      pend_q <= 1'b0;
      copied_q <= 1'b0;
      old_gap_q <= '0;
    end else begin
      active_q <= active_q ^ swap_i;
      if (row_valid_i) begin
        crossing_bank_q <= row_bank_o;
      end
      prev_valid_q <= row_valid_i;
      prev_row_q   <= row_i;
      if (swap_i) begin
        pend_q   <= 1'b1;
        copied_q <= 1'b0;
      end else if (copy_done_i) begin
        pend_q <= 1'b0;
      end
      if (copy_i) begin
        copied_q <= 1'b1;
      end
      if (old_read_i) begin
        old_gap_q <= '0;
      end else if (old_gap_q != '1) begin
        old_gap_q <= old_gap_q + 1'b1;
      end
    end
  end

  assign init_o = init_q;
  assign active_o = active_q;
  assign crossing_bank_o = crossing_bank_q;
  assign prev_valid_o = prev_valid_q;
  assign prev_row_o = prev_row_q;
  assign pend_o = pend_q;
  assign copied_o = copied_q;
  assign old_gap_o = old_gap_q;

endmodule
