`include "eul_assert.svh"

module eul_cal_tbl
  import eul_pkg::*;
#(
    localparam int unsigned TblRowW  = 256,
    localparam int unsigned RowAddrW = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  tbl_req_t                             tbl_req_i,
    output tbl_rsp_t                             tbl_rsp_o,
    input  logic                                 copy_i,
    output logic                                 copy_done_o,
    output logic                                 clear_done_o,
    input  logic                                 mask_re_i,
    input  logic                                 mask_bank_i,
    input  logic     [RowAddrW-1:0]              mask_row_i,
    output logic     [ TblRowW-1:0]              mask_o,
    input  logic                                 pu_re_i,
    input  logic                                 pu_bank_i,
    input  logic     [RowAddrW-1:0]              pu_row_i,
    output logic     [         1:0][TblRowW-1:0] pu_o
);

  // table 0 holds the masks, tables 1 and 2 the pile-up values of even and odd rings
  localparam int unsigned NumTables = 3;
  localparam int unsigned TblW = 2;
  localparam logic [TblW-1:0] TblMask = 2'd0;
  localparam logic [TblW-1:0] TblPuEven = 2'd1;
  localparam logic [RowAddrW-1:0] LastRow = RowAddrW'(NumRows - 1);
  localparam logic [TblAddrW-1:0] MaskWords = TblAddrW'(NumRows * 8);
  localparam logic [TblAddrW-1:0] PuBase = TblAddrW'('h200);
  localparam logic [TblAddrW-1:0] PuWords = TblAddrW'(NumRings * 16);

  typedef enum logic [1:0] {
    AccIdle,
    AccRead,
    AccData,
    AccHold
  } acc_state_e;

  // pipeline read requests per table
  logic [NumTables-1:0] pipe_re;
  logic [NumTables-1:0] pipe_bank;
  logic [NumTables-1:0][RowAddrW-1:0] pipe_row;
  logic [NumTables-1:0] pipe_re_q;
  logic [NumTables-1:0] pipe_bank_q;
  logic [NumTables-1:0][RowAddrW-1:0] pipe_row_q;

  assign pipe_re   = {pu_re_i, pu_re_i, mask_re_i};
  assign pipe_bank = {pu_bank_i, pu_bank_i, mask_bank_i};
  assign pipe_row  = {pu_row_i, pu_row_i, mask_row_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_re_q   <= '0;
      pipe_bank_q <= '0;
      pipe_row_q  <= '0;
    end else begin
      pipe_re_q   <= pipe_re;
      pipe_bank_q <= pipe_bank;
      pipe_row_q  <= pipe_row;
    end
  end

  // hardware clear after reset
  logic clearing_q;
  logic [RowAddrW-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q  <= 1'b1;
      clear_row_q <= '0;
    end else if (clearing_q) begin
      clearing_q  <= (clear_row_q != LastRow);
      clear_row_q <= clear_row_q + 1'b1;
    end
  end

  assign clear_done_o = !clearing_q;

  // register access, always to the shadow bank
  acc_state_e acc_state_q;
  logic acc_we_q;
  logic acc_bank_q;
  logic acc_hit_q;
  logic [TblW-1:0] acc_tbl_q;
  logic [RowAddrW-1:0] acc_row_q;
  logic [3:0] acc_slot_q;
  logic [31:0] acc_wdata_q;
  tbl_rsp_t rsp_q;

  logic [TblAddrW-1:0] pu_word;
  logic req_mask, req_pu;

  assign pu_word  = tbl_req_i.addr - PuBase;
  assign req_mask = (tbl_req_i.addr < MaskWords);
  assign req_pu   = (tbl_req_i.addr >= PuBase) && (pu_word < PuWords);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_state_q <= AccIdle;
      acc_we_q <= 1'b0;
      acc_bank_q <= 1'b0;
      acc_hit_q <= 1'b0;
      acc_tbl_q <= '0;
      acc_row_q <= '0;
      acc_slot_q <= '0;
      acc_wdata_q <= '0;
    end else begin
      unique case (acc_state_q)
        AccIdle: begin
          if (tbl_req_i.req && !clearing_q) begin
            acc_state_q <= AccRead;
            acc_we_q <= tbl_req_i.we;
            acc_bank_q <= tbl_req_i.bank;
            acc_hit_q <= req_mask || req_pu;
            acc_wdata_q <= tbl_req_i.wdata;
            if (req_pu) begin
              acc_tbl_q  <= TblPuEven + TblW'(pu_word[4]);
              acc_row_q  <= pu_word[8:5];
              acc_slot_q <= pu_word[3:0];
            end else begin
              acc_tbl_q  <= TblMask;
              acc_row_q  <= tbl_req_i.addr[6:3];
              acc_slot_q <= {1'b0, tbl_req_i.addr[2:0]};
            end
          end
        end
        AccRead: acc_state_q <= AccData;
        AccData: acc_state_q <= AccHold;
        AccHold: acc_state_q <= AccIdle;
        default: acc_state_q <= AccIdle;
      endcase
    end
  end

  // tables, one ram per table and bank
  logic [NumTables-1:0][1:0] ram_we;
  logic [NumTables-1:0][1:0] ram_re;
  logic [NumTables-1:0][1:0][RowAddrW-1:0] ram_waddr;
  logic [NumTables-1:0][1:0][RowAddrW-1:0] ram_raddr;
  logic [NumTables-1:0][1:0][TblRowW-1:0] ram_wdata;
  logic [NumTables-1:0][1:0][TblRowW-1:0] ram_rdata;

  for (genvar t = 0; t < NumTables; t++) begin : gen_tbl
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      eul_ram_1r1w #(
          .Depth(NumRows),
          .Width(TblRowW)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (ram_we[t][b]),
          .waddr_i(ram_waddr[t][b]),
          .wdata_i(ram_wdata[t][b]),
          .re_i   (ram_re[t][b]),
          .raddr_i(ram_raddr[t][b]),
          .rdata_o(ram_rdata[t][b])
      );
    end
  end

  // rows read by the pipeline, taken from the bank of the crossing
  logic [NumTables-1:0][TblRowW-1:0] pipe_rdata;
  logic [TblRowW-1:0] acc_rdata;
  logic [TblRowW-1:0] acc_merged;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      pipe_rdata[t] = ram_rdata[t][pipe_bank_q[t]];
    end
  end

  assign mask_o = pipe_rdata[TblMask];
  assign pu_o = {pipe_rdata[2], pipe_rdata[1]};
  assign acc_rdata = ram_rdata[acc_tbl_q][acc_bank_q];

  always_comb begin
    acc_merged = acc_rdata;
    if (acc_tbl_q == TblMask) begin
      acc_merged[32*acc_slot_q[2:0]+:32] = acc_wdata_q;
    end else begin
      acc_merged[16*acc_slot_q+:16] = acc_wdata_q[15:0];
    end
  end

  // copy of the active bank into the shadow, one crossing of pipeline reads
  logic copy_pend_q;
  logic [NumTables-1:0] copy_act_q, copy_act_d;
  logic [NumTables-1:0] copy_fin_q, copy_fin_d;
  logic [NumTables-1:0] copy_wr;
  logic copy_done_q;
  logic copy_all;

  always_comb begin
    copy_act_d = copy_act_q;
    copy_fin_d = copy_fin_q;
    for (int t = 0; t < NumTables; t++) begin
      copy_wr[t] = pipe_re_q[t] &&
          (copy_act_q[t] || (copy_pend_q && !copy_fin_q[t] && pipe_row_q[t] == '0));
      if (copy_wr[t]) begin
        copy_act_d[t] = (pipe_row_q[t] != LastRow);
        copy_fin_d[t] = (pipe_row_q[t] == LastRow);
      end
    end
    copy_all = copy_pend_q && (&copy_fin_q);
    if (copy_all) begin
      copy_fin_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pend_q <= 1'b0;
      copy_act_q  <= '0;
      copy_fin_q  <= '0;
      copy_done_q <= 1'b0;
    end else begin
      copy_pend_q <= (copy_pend_q && !copy_all) || copy_i;
      copy_act_q  <= copy_act_d;
      copy_fin_q  <= copy_fin_d;
      copy_done_q <= copy_all;
    end
  end

  assign copy_done_o = copy_done_q;

  // ram ports
  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      for (int b = 0; b < 2; b++) begin
        ram_re[t][b] = pipe_re[t] && (pipe_bank[t] == b[0]);
        ram_raddr[t][b] = pipe_row[t];
        if (acc_state_q == AccRead && acc_tbl_q == TblW'(t) && acc_bank_q == b[0]) begin
          ram_re[t][b] = 1'b1;
          ram_raddr[t][b] = acc_row_q;
        end

        ram_we[t][b] = 1'b0;
        ram_waddr[t][b] = pipe_row_q[t];
        ram_wdata[t][b] = pipe_rdata[t];
        if (clearing_q) begin
          ram_we[t][b] = 1'b1;
          ram_waddr[t][b] = clear_row_q;
          ram_wdata[t][b] = '0;
        end else if (acc_state_q == AccData && acc_we_q && acc_hit_q &&
                     acc_tbl_q == TblW'(t) && acc_bank_q == b[0]) begin
          ram_we[t][b] = 1'b1;
          ram_waddr[t][b] = acc_row_q;
          ram_wdata[t][b] = acc_merged;
        end else if (copy_wr[t] && pipe_bank_q[t] != b[0]) begin
          ram_we[t][b] = 1'b1;
        end
      end
    end
  end

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ack <= (acc_state_q == AccData);
      if (acc_state_q == AccData) begin
        if (!acc_hit_q || acc_we_q) begin
          rsp_q.rdata <= '0;
        end else if (acc_tbl_q == TblMask) begin
          rsp_q.rdata <= acc_rdata[32*acc_slot_q[2:0]+:32];
        end else begin
          rsp_q.rdata <= {16'h0000, acc_rdata[16*acc_slot_q+:16]};
        end
      end
    end
  end

  assign tbl_rsp_o = rsp_q;

  `EUL_ASSERT(
      AccessOnShadowPort,
      acc_state_q == AccRead |-> !(pipe_re[acc_tbl_q] && pipe_bank[acc_tbl_q] == acc_bank_q))
  `EUL_ASSERT(NoAccessDuringCopy, copy_pend_q |-> acc_state_q == AccIdle && !tbl_req_i.req)
  `EUL_ASSERT(NoCopyDuringClear, copy_i |-> !clearing_q)
  `EUL_ASSERT(ReqHeldUntilAck, tbl_req_i.req && !tbl_rsp_o.ack |=> tbl_req_i.req)
  `EUL_ASSERT(AckIsPulse, tbl_rsp_o.ack |=> !tbl_rsp_o.ack)
  `EUL_ASSERT(CopyFromPipeline, |copy_wr |-> copy_pend_q)

`ifndef SYNTHESIS
`ifndef EUL_ASAP7
  // the shadow bank equals the active bank once a copy is done
  for (genvar t = 0; t < NumTables; t++) begin : g_copy_check
    logic banks_equal;

    always_comb begin
      banks_equal = 1'b1;
      for (int r = 0; r < NumRows; r++) begin
        banks_equal &= gen_tbl[t].gen_bank[0].u_ram.g_model.mem_q[r] ==
            gen_tbl[t].gen_bank[1].u_ram.g_model.mem_q[r];
      end
    end

    `EUL_ASSERT(CopyLeavesBanksEqual, copy_done_q |-> banks_equal)
  end
`endif
`endif

endmodule
