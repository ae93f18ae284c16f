`include "eul_assert.svh"

module eul_gdl_tbl
  import eul_pkg::*;
  import eul_gdl_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  rd_req_i,
    input  logic [TblRowIdxW-1:0] rd_row_i,
    input  logic                  rd_bank_i,
    output logic                  rd_valid_o,
    output logic [TblRowIdxW-1:0] rd_row_o,
    output logic [   TblRowW-1:0] rd_data_o,
    input  logic                  acc_req_i,
    input  logic                  acc_bank_i,
    input  logic                  acc_we_i,
    input  logic [TblRowIdxW-1:0] acc_row_i,
    input  logic [   TblColW-1:0] acc_col_i,
    input  logic [          31:0] acc_wdata_i,
    output logic                  acc_ack_o,
    output logic [          31:0] acc_rdata_o,
    input  logic                  copy_i,
    output logic                  copy_done_o,
    output logic                  clear_done_o
);

  localparam logic [TblRowIdxW-1:0] LastRow = TblRowIdxW'(TblRows - 1);
  localparam int unsigned NumWords = TblRowW / 32;

  typedef enum logic [1:0] {
    AccIdle,
    AccIssue,
    AccRead,
    AccResp
  } acc_state_e;

  typedef logic [NumWords-1:0][31:0] row_words_t;

  // clear of both banks after reset
  logic clear_done_q;
  logic [TblRowIdxW-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_done_q <= 1'b0;
      clear_row_q  <= '0;
    end else if (!clear_done_q) begin
      clear_row_q  <= clear_row_q + TblRowIdxW'(1);
      clear_done_q <= (clear_row_q == LastRow);
    end
  end

  assign clear_done_o = clear_done_q;

  // word access, registered first, then the row is read and written back with one word replaced
  acc_state_e acc_state_q;
  logic acc_start;
  logic acc_issue;
  logic acc_bank_q;
  logic acc_we_q;
  logic [TblRowIdxW-1:0] acc_row_q;
  logic [TblColW-1:0] acc_col_q;
  logic [31:0] acc_wdata_q;
  logic acc_ack_q;
  logic [31:0] acc_rdata_q;
  logic acc_write;
  row_words_t acc_row_data;
  row_words_t acc_merged;

  assign acc_start = (acc_state_q == AccIdle) && acc_req_i && clear_done_q;
  assign acc_issue = (acc_state_q == AccIssue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_state_q <= AccIdle;
      acc_bank_q  <= 1'b0;
      acc_we_q    <= 1'b0;
      acc_row_q   <= '0;
      acc_col_q   <= '0;
      acc_wdata_q <= '0;
      acc_ack_q   <= 1'b0;
      acc_rdata_q <= '0;
    end else begin
      acc_ack_q   <= 1'b0;
      acc_rdata_q <= '0;
      unique case (acc_state_q)
        AccIdle: begin
          if (acc_start) begin
            acc_state_q <= AccIssue;
            acc_bank_q  <= acc_bank_i;
            acc_we_q    <= acc_we_i;
            acc_row_q   <= acc_row_i;
            acc_col_q   <= acc_col_i;
            acc_wdata_q <= acc_wdata_i;
          end
        end
        AccIssue: begin
          acc_state_q <= AccRead;
        end
        AccRead: begin
          acc_state_q <= AccResp;
          acc_ack_q   <= 1'b1;
          acc_rdata_q <= acc_we_q ? '0 : acc_row_data[acc_col_q];
        end
        default: begin
          acc_state_q <= AccIdle;
        end
      endcase
    end
  end

  assign acc_ack_o   = acc_ack_q;
  assign acc_rdata_o = acc_rdata_q;
  assign acc_write   = (acc_state_q == AccRead) && acc_we_q;

  always_comb begin
    acc_merged = acc_row_data;
    acc_merged[acc_col_q] = acc_wdata_q;
  end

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

  // selects of the row-wide muxes, copied once per word to keep their fan-out low
  logic [NumWords-1:0] rd_bank_word_q;
  logic [NumWords-1:0] acc_bank_word_q;
  logic [NumWords-1:0] copy_word_q;
  logic [NumWords-1:0] clear_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_word_q <= '0;
      acc_bank_word_q <= '0;
      copy_word_q <= '0;
      clear_word_q <= '1;
    end else begin
      if (rd_en_q) begin
        rd_bank_word_q <= {NumWords{rd_bank_now_q}};
      end
      if (acc_start) begin
        acc_bank_word_q <= {NumWords{acc_bank_i}};
      end
      copy_word_q <= {NumWords{rd_copy}};
      if (clear_row_q == LastRow) begin
        clear_word_q <= '0;
      end
    end
  end

  // RAM controls, registered
  logic [1:0] ram_we_q;
  logic [1:0][TblRowIdxW-1:0] ram_waddr_q;
  logic [1:0] ram_re_q;
  logic [1:0][TblRowIdxW-1:0] ram_raddr_q;
  row_words_t ram_wdata;
  row_words_t [1:0] ram_rdata;
  row_words_t rd_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_we_q <= '1;
      ram_waddr_q <= '0;
      ram_re_q <= '0;
      ram_raddr_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        ram_re_q[b] <= 1'b0;
        ram_raddr_q[b] <= rd_row_i;
        if (acc_start && (acc_bank_i == 1'(b))) begin
          ram_re_q[b] <= 1'b1;
          ram_raddr_q[b] <= acc_row_i;
        end else if (rd_req_i && (rd_bank_i == 1'(b))) begin
          ram_re_q[b] <= 1'b1;
        end

        ram_we_q[b] <= 1'b0;
        ram_waddr_q[b] <= acc_row_q;
        if (!clear_done_q) begin
          ram_we_q[b] <= (clear_row_q != LastRow);
          ram_waddr_q[b] <= clear_row_q + TblRowIdxW'(1);
        end else if (rd_copy && (rd_bank_now_q != 1'(b))) begin
          ram_we_q[b] <= 1'b1;
          ram_waddr_q[b] <= rd_row_now_q;
        end else if (acc_issue && acc_we_q && (acc_bank_q == 1'(b))) begin
          ram_we_q[b] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NumWords; w++) begin
      rd_words[w] = ram_rdata[rd_bank_word_q[w]][w];
      acc_row_data[w] = ram_rdata[acc_bank_word_q[w]][w];
      ram_wdata[w] = copy_word_q[w] ? rd_words[w] : acc_merged[w];
      if (clear_word_q[w]) begin
        ram_wdata[w] = '0;
      end
    end
  end

  assign rd_data_o = rd_words;

  // one RAM per bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    eul_ram_1r1w #(
        .Depth(TblRows),
        .Width(TblRowW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_we_q[b]),
        .waddr_i(ram_waddr_q[b]),
        .wdata_i(ram_wdata),
        .re_i   (ram_re_q[b]),
        .raddr_i(ram_raddr_q[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  // the pipeline reads the active bank and word accesses reach the shadow
  `EUL_ASSERT(ReadPortFree, acc_start && rd_req_i |-> acc_bank_i != rd_bank_i)
  `EUL_ASSERT(WriteKinds, ram_we_q != 2'b00 |-> !clear_done_q || copy_write || acc_write)
  `EUL_ASSERT(ReadKinds, ram_re_q != 2'b00 |-> rd_en_q || acc_issue)
  `EUL_ASSERT(CopyNoAccess, copy_write |-> !acc_write)
  `EUL_ASSERT(ClearWords, clear_word_q == {NumWords{!clear_done_q}})
  `EUL_ASSERT(CopyWords, copy_word_q == {NumWords{copy_write}})
  `EUL_ASSERT(CopyAfterClear, copy_i |-> clear_done_q)
  `EUL_ASSERT(CopyOnce, copy_i |-> !copy_arm_q && !copy_run_q && !rd_copy_q)
  `EUL_ASSERT(
      CopyRows,
      rd_copy_q && rd_valid_q && rd_row_q != LastRow |=> rd_copy_q && rd_valid_q && rd_row_q == $past
      (rd_row_q) + TblRowIdxW'(1))
  `EUL_ASSERT(AckOneCycle, acc_ack_o |=> !acc_ack_o)

endmodule
