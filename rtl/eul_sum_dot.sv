`include "eul_assert.svh"

module eul_sum_dot #(
    parameter int unsigned MagW = 17,
    parameter int unsigned FracW = 16,
    parameter int unsigned IntW = 24,
    parameter int unsigned NumSteps = 8,
    localparam int unsigned OpW = 16,
    localparam int unsigned ProdW = 2 * OpW,
    localparam int unsigned NumLanes = 2
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // assertions disable on the reset as well
    // verilator lint_on SYNCASYNCNET
    input logic term_valid_i,
    input logic term_first_i,
    input logic term_last_i,
    input logic [NumLanes-1:0] term_neg_i,
    input logic [NumLanes-1:0][MagW-1:0] term_mag_i,
    input logic [NumLanes-1:0][OpW-1:0] term_coef_i,
    input logic sq_valid_i,
    input logic [NumLanes-1:0][OpW-1:0] sq_op_i,
    output logic sq_valid_o,
    output logic [NumLanes-1:0][ProdW-1:0] sq_o,
    output logic res_valid_o,
    output logic signed [IntW-1:0] res_o
);

  localparam int unsigned HighW = MagW - OpW;
  localparam int unsigned HiW = MagW + 1;
  localparam int unsigned FullW = HiW + OpW;
  localparam int unsigned WholeW = FullW - FracW;
  localparam int unsigned FracAccW = FracW + $clog2(NumSteps) + 1;
  localparam int unsigned FracTotW = FracAccW + 1;

  // multiply, the low half on a 16x16 multiplier and the few high bits beside it
  logic                               mul_valid_q;
  logic                               mul_first_q;
  logic                               mul_last_q;
  logic                               mul_sq_q;
  logic [NumLanes-1:0]                mul_neg_q;
  logic [NumLanes-1:0][    ProdW-1:0] mul_lo_q;
  logic [NumLanes-1:0][HighW+OpW-1:0] mul_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_first_q <= 1'b0;
      mul_last_q  <= 1'b0;
      mul_sq_q    <= 1'b0;
    end else begin
      mul_valid_q <= term_valid_i;
      mul_first_q <= term_valid_i && term_first_i;
      mul_last_q  <= term_valid_i && term_last_i;
      mul_sq_q    <= sq_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    mul_neg_q <= term_neg_i;
    for (int l = 0; l < NumLanes; l++) begin
      if (sq_valid_i) begin
        mul_lo_q[l] <= ProdW'(sq_op_i[l]) * ProdW'(sq_op_i[l]);
      end else begin
        mul_lo_q[l] <= ProdW'(term_mag_i[l][OpW-1:0]) * ProdW'(term_coef_i[l]);
      end
      mul_hi_q[l] <= (HighW + OpW)'(term_mag_i[l][MagW-1:OpW]) * (HighW + OpW)'(term_coef_i[l]);
    end
  end

  assign sq_valid_o = mul_sq_q;
  assign sq_o       = mul_lo_q;

  // whole and fraction parts of each product
  logic                            cmb_valid_q;
  logic                            cmb_first_q;
  logic                            cmb_last_q;
  logic [NumLanes-1:0]             cmb_neg_q;
  logic [NumLanes-1:0][WholeW-1:0] cmb_whole_q;
  logic [NumLanes-1:0][ FracW-1:0] cmb_frac_q;
  logic [NumLanes-1:0][ FullW-1:0] full;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      full[l] = {HiW'(mul_hi_q[l]) + HiW'(mul_lo_q[l][ProdW-1:OpW]), mul_lo_q[l][OpW-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmb_valid_q <= 1'b0;
      cmb_first_q <= 1'b0;
      cmb_last_q  <= 1'b0;
    end else begin
      cmb_valid_q <= mul_valid_q;
      cmb_first_q <= mul_first_q;
      cmb_last_q  <= mul_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cmb_neg_q <= mul_neg_q;
    for (int l = 0; l < NumLanes; l++) begin
      cmb_whole_q[l] <= full[l][FullW-1:FracW];
      cmb_frac_q[l]  <= full[l][FracW-1:0];
    end
  end

  // accumulate, a negative term as its complement plus one
  logic                              acc_last_q;
  logic [NumLanes-1:0][    IntW-1:0] acc_whole_q;
  logic [NumLanes-1:0][FracAccW-1:0] acc_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_last_q <= 1'b0;
    end else begin
      acc_last_q <= cmb_last_q;
    end
  end

  logic [NumLanes-1:0][    IntW-1:0] whole;
  logic [NumLanes-1:0][FracAccW-1:0] frac;

  logic [NumLanes-1:0][   FracW-1:0] frac_inv;

  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      frac_inv[l] = ~cmb_frac_q[l];
      if (cmb_neg_q[l]) begin
        whole[l] = ~IntW'(cmb_whole_q[l]);
        frac[l]  = FracAccW'(frac_inv[l]);
      end else begin
        whole[l] = IntW'(cmb_whole_q[l]);
        frac[l]  = FracAccW'(cmb_frac_q[l]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmb_valid_q) begin
      for (int l = 0; l < NumLanes; l++) begin
        acc_whole_q[l] <= (cmb_first_q ? '0 : acc_whole_q[l]) + whole[l];
        acc_frac_q[l]  <= (cmb_first_q ? '0 : acc_frac_q[l]) + frac[l] + FracAccW'(cmb_neg_q[l]);
      end
    end
  end

  // merge the lanes and floor
  logic                       tot_valid_q;
  logic signed [    IntW-1:0] tot_whole_q;
  logic        [FracTotW-1:0] tot_frac_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tot_valid_q <= 1'b0;
    end else begin
      tot_valid_q <= acc_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_last_q) begin
      tot_whole_q <= acc_whole_q[0] + acc_whole_q[1];
      tot_frac_q  <= FracTotW'(acc_frac_q[0]) + FracTotW'(acc_frac_q[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
      res_o       <= '0;
    end else begin
      res_valid_o <= tot_valid_q;
      if (tot_valid_q) begin
        res_o <= tot_whole_q + signed'(IntW'(tot_frac_q >> FracW));
      end
    end
  end

  `EUL_ASSERT(TermOrSquare, !(term_valid_i && sq_valid_i))

  if (MagW <= OpW) begin : gen_mag_check
    $error("magnitude must be wider than a multiplier operand");
  end

endmodule
