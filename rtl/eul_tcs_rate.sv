`include "eul_assert.svh"

module eul_tcs_rate
  import eul_pkg::*;
#(
    localparam int unsigned NumWords = 2 * NumAlgos,
    localparam int unsigned WordW = $clog2(NumWords)
) (
    input  logic                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                decide_i,
    input  logic [NumAlgos-1:0] pre_i,
    input  logic [NumAlgos-1:0] pass_i,
    input  logic                clear_i,
    input  logic                rd_req_i,
    input  logic [   WordW-1:0] rd_word_i,
    output logic                rd_ack_o,
    output logic [        31:0] rd_data_o,
    output logic                ready_o
);

  localparam int unsigned CountW = 32;
  localparam int unsigned RowCounters = 16;
  localparam int unsigned RateRows = NumWords / RowCounters;
  localparam int unsigned RowDataW = RowCounters * CountW;
  localparam int unsigned RowIdxW = $clog2(RateRows);
  localparam int unsigned SlotW = $clog2(RowCounters);
  localparam int unsigned PhaseW = $clog2(CyclesPerXing);

  // phases count from the cycle in which the L1A is issued (phase 0)
  localparam logic [PhaseW-1:0] ServePhase = PhaseW'(1);
  localparam logic [PhaseW-1:0] FirstRowPhase = PhaseW'(2);
  localparam logic [PhaseW-1:0] LastRowPhase = PhaseW'(2 + RateRows - 1);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerXing - 1);
  localparam logic [RowIdxW-1:0] LastRow = RowIdxW'(RateRows - 1);

  if (NumWords % RowCounters != 0 || 2 + RateRows > CyclesPerXing) begin : g_rows_check
    $error("rate counter rows do not fit one crossing");
  end

  typedef enum logic [1:0] {
    RdIdle,
    RdWait,
    RdData,
    RdDone
  } rd_state_e;

  // clear after reset
  logic clear_done_q;
  logic [RowIdxW-1:0] clear_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_done_q <= 1'b0;
      clear_row_q  <= '0;
    end else if (!clear_done_q) begin
      clear_row_q  <= clear_row_q + RowIdxW'(1);
      clear_done_q <= (clear_row_q == LastRow);
    end
  end

  assign ready_o = clear_done_q;

  // l1a phase
  logic l1a_q;
  logic seen_q;
  logic [PhaseW-1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1a_q   <= 1'b0;
      seen_q  <= 1'b0;
      phase_q <= '0;
    end else begin
      l1a_q <= decide_i;
      if (l1a_q) begin
        seen_q  <= 1'b1;
        phase_q <= PhaseW'(1);
      end else begin
        phase_q <= (phase_q == LastPhase) ? '0 : phase_q + PhaseW'(1);
      end
    end
  end

  // clears since the latest l1a, and the same as it stood in the cycle before
  // the setup phase of a read arriving now; a clear pulse in the setup cycle
  // itself also zeroes the read
  logic pend_q;
  logic pend_late_q;
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= 1'b0;
      pend_late_q <= 1'b0;
      clear_q     <= 1'b0;
    end else begin
      pend_q      <= clear_i || (pend_q && !l1a_q);
      pend_late_q <= pend_q;
      clear_q     <= clear_i;
    end
  end

  // crossing being counted, pre and pass interleaved as in the address map, and
  // whether it is the first crossing counted after a clear
  logic [NumWords-1:0] cur_inc_q;
  logic cur_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_inc_q  <= '0;
      cur_zero_q <= 1'b0;
    end else if (decide_i) begin
      for (int a = 0; a < NumAlgos; a++) begin
        cur_inc_q[2*a]   <= pre_i[a];
        cur_inc_q[2*a+1] <= pass_i[a];
      end
      cur_zero_q <= clear_i || (pend_q && !l1a_q);
    end
  end

  // update read, one row per cycle
  logic upd_read;
  logic [RowIdxW-1:0] upd_row;
  logic upd_q;
  logic [RowIdxW-1:0] upd_row_q;
  logic [RowCounters-1:0] upd_inc_q;
  logic [RowCounters-1:0] upd_zero_q;

  assign upd_read = seen_q && phase_q >= FirstRowPhase && phase_q <= LastRowPhase;
  assign upd_row  = RowIdxW'(phase_q - FirstRowPhase);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_q      <= 1'b0;
      upd_row_q  <= '0;
      upd_inc_q  <= '0;
      upd_zero_q <= '1;
    end else begin
      upd_q <= upd_read;
      if (upd_read) begin
        upd_row_q  <= upd_row;
        upd_inc_q  <= cur_inc_q[RowCounters*upd_row+:RowCounters];
        upd_zero_q <= {RowCounters{cur_zero_q}};
      end
    end
  end

  // apb read, served in the cycle after an l1a, when every earlier crossing is written
  rd_state_e rd_state_q;
  logic [RowIdxW-1:0] rd_row_q;
  logic [SlotW-1:0] rd_slot_q;
  logic rd_zero_q;
  logic rd_new;
  logic rd_pending;
  logic serve;
  logic [RowIdxW-1:0] rd_row;

  assign rd_new = rd_state_q == RdIdle && rd_req_i;
  assign rd_pending = rd_new || rd_state_q == RdWait;
  assign serve = rd_pending && clear_done_q && (!seen_q || phase_q == ServePhase);
  assign rd_row = rd_new ? rd_word_i[WordW-1-:RowIdxW] : rd_row_q;

  // counter ram
  logic ram_re;
  logic [RowIdxW-1:0] ram_raddr;
  logic [RowDataW-1:0] ram_rdata;
  logic ram_we;
  logic [RowIdxW-1:0] ram_waddr;
  logic [RowDataW-1:0] ram_wdata;
  logic [RowDataW-1:0] row_sum;

  assign ram_re    = upd_read || serve;
  assign ram_raddr = upd_read ? upd_row : rd_row;

  // the sum goes straight from the read data into the write port, so a row is
  // rewritten in the cycle after it is read and the next crossing finds it done.
  // The zero select is kept once per counter to limit its fanout, and its reset
  // value also makes the zero rows of the clear after reset.
  always_comb begin
    for (int i = 0; i < RowCounters; i++) begin
      row_sum[CountW*i+:CountW] = (upd_zero_q[i] ? '0 : ram_rdata[CountW*i+:CountW]) +
          CountW'(upd_inc_q[i]);
    end
  end

  assign ram_we    = !clear_done_q || upd_q;
  assign ram_waddr = clear_done_q ? upd_row_q : clear_row_q;
  assign ram_wdata = row_sum;

  eul_ram_1r1w #(
      .Depth(RateRows),
      .Width(RowDataW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RdIdle;
      rd_row_q   <= '0;
      rd_slot_q  <= '0;
      rd_zero_q  <= 1'b0;
      rd_ack_o   <= 1'b0;
      rd_data_o  <= '0;
    end else begin
      rd_ack_o  <= 1'b0;
      rd_data_o <= '0;
      unique case (rd_state_q)
        RdIdle: begin
          if (rd_req_i) begin
            rd_state_q <= serve ? RdData : RdWait;
            rd_row_q   <= rd_row;
            rd_slot_q  <= rd_word_i[SlotW-1:0];
            rd_zero_q  <= pend_late_q || clear_q;
          end
        end
        RdWait: begin
          if (serve) begin
            rd_state_q <= RdData;
          end
        end
        RdData: begin
          rd_state_q <= RdDone;
          rd_ack_o   <= 1'b1;
          rd_data_o  <= rd_zero_q ? '0 : ram_rdata[CountW*rd_slot_q+:CountW];
        end
        default: begin
          rd_state_q <= RdIdle;
        end
      endcase
    end
  end

  // schedule
  `EUL_ASSERT(L1aEveryCrossing, l1a_q && seen_q |-> phase_q == '0)
  `EUL_ASSERT(NoCountWhileClearing, !clear_done_q |-> !decide_i && !upd_read && !upd_q)
  `EUL_ASSERT(ClearWritesZero, !clear_done_q |-> &upd_zero_q && upd_inc_q == '0)
  `EUL_ASSERT(OneReader, !(upd_read && serve))

  // a row is never read in the cycle it is written, so neither reader needs a bypass
  `EUL_ASSERT(NoReadOfWrittenRow, ram_re && ram_we |-> ram_raddr != ram_waddr)

  // every counter of a rewritten row keeps its count, steps by one or wraps to 0 on its own
  for (genvar i = 0; i < RowCounters; i++) begin : g_slot_check
    logic [CountW-1:0] old_count;
    logic [CountW-1:0] new_count;

    assign old_count = ram_rdata[CountW*i+:CountW];
    assign new_count = ram_wdata[CountW*i+:CountW];

    `EUL_ASSERT(CountKept, upd_q && !upd_zero_q[i] && !upd_inc_q[i] |-> new_count == old_count)
    `EUL_ASSERT(CountSteps,
                upd_q && !upd_zero_q[i] && upd_inc_q[i] && old_count != '1 |-> new_count == old_count + 1'b1)
    `EUL_ASSERT(CountWraps,
                upd_q && !upd_zero_q[i] && upd_inc_q[i] && old_count == '1 |-> new_count == '0)
  end

  // read handshake
  `EUL_ASSERT(ReqHeld, rd_req_i && !rd_ack_o |=> rd_req_i)
  `EUL_ASSERT(WordHeld, rd_state_q == RdWait |-> rd_req_i && rd_row == rd_word_i[WordW-1-:RowIdxW])
  `EUL_ASSERT(AckOneCycle, rd_ack_o |=> !rd_ack_o)

endmodule
