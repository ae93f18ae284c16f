`include "eul_assert.svh"

module eul_gdl_tbl
  import eul_pkg::*;
  import eul_gdl_pkg::*;
#(
    parameter int unsigned Width = 64
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  rd_req_i,
    input  logic [TblRowIdxW-1:0] rd_row_i,
    input  logic                  rd_bank_i,
    output logic                  rd_valid_o,
    output logic [TblRowIdxW-1:0] rd_row_o,
    output logic [     Width-1:0] rd_data_o,
    input  logic                  acc_req_i,
    input  logic                  acc_bank_i,
    input  logic                  acc_we_i,
    input  logic [TblRowIdxW-1:0] acc_row_i,
    output logic                  acc_valid_o,
    output logic [     Width-1:0] acc_row_o,
    input  logic [     Width-1:0] acc_wrow_i,
    input  logic                  copy_i,
    output logic                  copy_done_o,
    output logic                  clear_done_o
);

  localparam logic [TblRowIdxW-1:0] LastRow = TblRowIdxW'(TblRows - 1);
  localparam int unsigned Depth = 2 * TblRows;
  localparam int unsigned AddrW = TblRowIdxW + 1;
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam int unsigned NumWords = (Width + 31) / 32;

  typedef enum logic [2:0] {
    AccIdle,
    AccWait,
    AccIssue,
    AccRead,
    AccResp
  } acc_state_e;

  // clear of both banks after reset
  logic clear_done_q;
  logic [AddrW-1:0] clear_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_done_q <= 1'b0;
      clear_addr_q <= '0;
    end else if (!clear_done_q) begin
      clear_addr_q <= clear_addr_q + AddrW'(1);
      clear_done_q <= (clear_addr_q == LastAddr);
    end
  end

  assign clear_done_o = clear_done_q;

  // word access: it takes the read port in a cycle the pipeline leaves free,
  // then writes the merged row back in the cycle its row arrives
  acc_state_e acc_state_q;
  logic acc_issue;
  logic acc_write;

  assign acc_issue = (acc_state_q == AccWait) && !rd_req_i;
  assign acc_write = (acc_state_q == AccRead) && acc_we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_state_q <= AccIdle;
    end else begin
      unique case (acc_state_q)
        AccIdle: begin
          if (acc_req_i && clear_done_q) begin
            acc_state_q <= AccWait;
          end
        end
        AccWait: begin
          if (acc_issue) begin
            acc_state_q <= AccIssue;
          end
        end
        AccIssue: begin
          acc_state_q <= AccRead;
        end
        AccRead: begin
          acc_state_q <= AccResp;
        end
        default: begin
          acc_state_q <= AccIdle;
        end
      endcase
    end
  end

  assign acc_valid_o = (acc_state_q == AccRead);

  // pipeline read, requested one cycle ahead so that the RAM pins are driven from flops
  logic rd_en_q;
  logic [TblRowIdxW-1:0] rd_row_now_q;
  logic rd_bank_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
      rd_row_now_q <= '0;
      rd_bank_now_q <= 1'b0;
    end else begin
      rd_en_q <= rd_req_i;
      if (rd_req_i) begin
        rd_row_now_q  <= rd_row_i;
        rd_bank_now_q <= rd_bank_i;
      end
    end
  end

  // copy of the rows read by the pipeline into the other bank
  logic copy_arm_q;
  logic copy_run_q;
  logic copy_start;
  logic rd_copy;
  logic rd_valid_q;
  logic rd_copy_q;
  logic [TblRowIdxW-1:0] rd_row_q;
  logic copy_write;
  logic copy_done_q;

  assign copy_start = copy_arm_q && rd_en_q && (rd_row_now_q == '0);
  assign rd_copy = rd_en_q && (copy_run_q || copy_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_arm_q <= 1'b0;
      copy_run_q <= 1'b0;
    end else begin
      if (copy_i) begin
        copy_arm_q <= 1'b1;
      end else if (copy_start) begin
        copy_arm_q <= 1'b0;
      end
      if (rd_copy) begin
        copy_run_q <= (rd_row_now_q != LastRow);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_copy_q <= 1'b0;
      rd_row_q <= '0;
      copy_done_q <= 1'b0;
    end else begin
      rd_valid_q  <= rd_en_q;
      rd_copy_q   <= rd_copy;
      copy_done_q <= copy_write && (rd_row_q == LastRow);
      if (rd_en_q) begin
        rd_row_q <= rd_row_now_q;
      end
    end
  end

  assign copy_write  = rd_valid_q && rd_copy_q;
  assign copy_done_o = copy_done_q;
  assign rd_valid_o  = rd_valid_q;
  assign rd_row_o    = rd_row_q;

  // selects of the row-wide write mux, copied once per 32 bits to keep their fan-out low
  logic [NumWords-1:0] copy_word_q;
  logic [NumWords-1:0] clear_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_word_q  <= '0;
      clear_word_q <= '1;
    end else begin
      copy_word_q <= {NumWords{rd_copy}};
      if (clear_addr_q == LastAddr) begin
        clear_word_q <= '0;
      end
    end
  end

  // RAM controls, registered; both banks share one RAM, the bank is the top address bit
  logic ram_we_q;
  logic [AddrW-1:0] ram_waddr_q;
  logic ram_re_q;
  logic [AddrW-1:0] ram_raddr_q;
  logic [Width-1:0] ram_rdata;
  logic [Width-1:0] ram_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_we_q <= 1'b1;
      ram_waddr_q <= '0;
      ram_re_q <= 1'b0;
      ram_raddr_q <= '0;
    end else begin
      ram_re_q <= rd_req_i || acc_issue;
      ram_raddr_q <= rd_req_i ? {rd_bank_i, rd_row_i} : {acc_bank_i, acc_row_i};

      ram_we_q <= 1'b0;
      ram_waddr_q <= {acc_bank_i, acc_row_i};
      if (!clear_done_q) begin
        ram_we_q <= (clear_addr_q != LastAddr);
        ram_waddr_q <= clear_addr_q + AddrW'(1);
      end else if (rd_copy) begin
        ram_we_q <= 1'b1;
        ram_waddr_q <= {!rd_bank_now_q, rd_row_now_q};
      end else if ((acc_state_q == AccIssue) && acc_we_i) begin
        ram_we_q <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Width; b++) begin
      ram_wdata[b] = !clear_word_q[b/32] && (copy_word_q[b/32] ? ram_rdata[b] : acc_wrow_i[b]);
    end
  end

  assign rd_data_o = ram_rdata;
  assign acc_row_o = ram_rdata;

  eul_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we_q),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wdata),
      .re_i   (ram_re_q),
      .raddr_i(ram_raddr_q),
      .rdata_o(ram_rdata)
  );

  // the pipeline has the read port whenever it asks, and word accesses reach the shadow bank
  `EUL_ASSERT(ReadPortShared, acc_issue |-> !rd_req_i)
  `EUL_ASSERT(ShadowOnly, acc_write && rd_en_q |-> acc_bank_i != rd_bank_now_q)
  `EUL_ASSERT(AccReqHeld, acc_state_q != AccIdle && acc_state_q != AccResp |-> acc_req_i && $stable
                          (acc_bank_i) && $stable(acc_we_i) && $stable(acc_row_i))
  `EUL_ASSERT(WriteKinds, ram_we_q |-> !clear_done_q || copy_write || acc_write)
  `EUL_ASSERT(ReadKinds, ram_re_q |-> rd_en_q || acc_state_q == AccIssue)
  `EUL_ASSERT(CopyNoAccess, copy_write |-> !acc_write)
  `EUL_ASSERT(ClearWords, clear_word_q == {NumWords{!clear_done_q}})
  `EUL_ASSERT(CopyWords, copy_word_q == {NumWords{copy_write}})
  `EUL_ASSERT(CopyAfterClear, copy_i |-> clear_done_q)
  `EUL_ASSERT(CopyOnce, copy_i |-> !copy_arm_q && !copy_run_q && !rd_copy_q)
  `EUL_ASSERT(
      CopyRows,
      rd_copy_q && rd_valid_q && rd_row_q != LastRow |=> rd_copy_q && rd_valid_q && rd_row_q == $past
      (rd_row_q) + TblRowIdxW'(1))

`ifndef SYNTHESIS
`ifndef EUL_ASAP7
  // the shadow bank equals the active bank once a copy is done
  logic banks_equal;

  always_comb begin
    banks_equal = 1'b1;
    for (int r = 0; r < TblRows; r++) begin
      banks_equal &= u_ram.g_model.mem_q[{1'b0, TblRowIdxW'(r)}] ==
          u_ram.g_model.mem_q[{1'b1, TblRowIdxW'(r)}];
    end
  end

  `EUL_ASSERT(CopyLeavesBanksEqual, copy_done_q |-> banks_equal)
`endif

  // the pipeline reads at most eight rows back to back, so an access never waits a crossing
  logic [3:0] acc_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_wait_q <= '0;
    end else begin
      acc_wait_q <= (acc_state_q == AccWait) ? acc_wait_q + 4'd1 : '0;
    end
  end

  `EUL_ASSERT(AccWaitBound, acc_wait_q < 4'(CyclesPerXing))
`endif

endmodule
