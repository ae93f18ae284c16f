module swap_cal_copy
  import eul_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                row_valid_i,
    input logic [         3:0] row_i,
    input logic                swap_i,
    input logic                copy_i,
    input logic                req_i,
    input logic                we_i,
    input logic [TblAddrW-1:0] addr_i,
    input logic [        31:0] wdata_i,
    input logic [TblAddrW-1:0] watch_i,
    input logic [         3:0] eq_row_i
);

  localparam int unsigned TblRowW = 256;
  localparam int unsigned NumTables = 3;
  localparam int unsigned PuLag = 4;
  localparam int unsigned OldBankGap = 6;
  localparam logic [3:0] LastRow = 4'(NumRows - 1);
  localparam int unsigned MaskWords = NumRows * 8;
  localparam logic [TblAddrW-1:0] PuBase = TblAddrW'('h200);
  localparam int unsigned PuWords = 2 * NumRows * 16;

  // a table word as the specification lays it out
  typedef struct packed {
    logic       pu;
    logic [1:0] table_idx;
    logic [3:0] row;
    logic [3:0] slot;
  } place_t;

  function automatic logic word_valid(logic [TblAddrW-1:0] word);
    return 32'(word) < MaskWords || (word >= PuBase && 32'(word - PuBase) < PuWords);
  endfunction

  function automatic place_t place_of(logic [TblAddrW-1:0] word);
    place_t place;
    logic [TblAddrW-1:0] pu_word;
    logic [TblAddrW-1:0] ring;
    pu_word = word - PuBase;
    ring = pu_word / 16;
    place.pu = word >= PuBase;
    if (place.pu) begin
      place.table_idx = 2'd1 + 2'(ring % 2);
      place.row = 4'(ring / 2);
      place.slot = 4'(pu_word % 16);
    end else begin
      place.table_idx = 2'd0;
      place.row = 4'(word / 8);
      place.slot = 4'(word % 8);
    end
    return place;
  endfunction

  function automatic logic [31:0] word_in_row(place_t place, logic [TblRowW-1:0] row);
    if (place.pu) begin
      return {16'h0000, row[16*place.slot+:16]};
    end
    return row[32*place.slot[2:0]+:32];
  endfunction

  tbl_req_t tbl_req;
  tbl_rsp_t tbl_rsp;
  logic copy_done;
  logic clear_done;
  logic [TblRowW-1:0] mask;
  logic [1:0][TblRowW-1:0] pu;

  // the pile-up reads four cycles behind the mask reads, as in eul_cal
  logic [PuLag:0] lag_valid_q;
  logic [PuLag:0][3:0] lag_row_q;
  logic [PuLag:0] lag_bank_q;

  // rows of a crossing, swaps and copies, and the held access
  logic init;
  logic active;
  logic row_bank;
  logic crossing_bank;
  logic prev_valid;
  logic [3:0] prev_row;
  logic pend;
  logic copied;
  logic [3:0] old_gap;
  logic old_read;
  logic req_q;
  logic ack_q;
  tbl_req_t req_held_q;

  swap_schedule #(
      .RowW      (4),
      .Rows      (NumRows),
      .GapW      (4),
      .OldBankGap(OldBankGap)
  ) u_schedule (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_valid_i    (row_valid_i),
      .row_i          (row_i),
      .swap_i         (swap_i),
      .copy_i         (copy_i),
      .access_busy_i  (req_i || req_q),
      .clear_done_i   (clear_done),
      .copy_done_i    (copy_done),
      .old_read_i     (old_read),
      .init_o         (init),
      .active_o       (active),
      .row_bank_o     (row_bank),
      .crossing_bank_o(crossing_bank),
      .prev_valid_o   (prev_valid),
      .prev_row_o     (prev_row),
      .pend_o         (pend),
      .copied_o       (copied),
      .old_gap_o      (old_gap)
  );

  always @(posedge clk_i) begin
    assume (word_valid(watch_i) && 32'(eq_row_i) < NumRows);
    if (!init) begin
      assume (watch_i == $past(watch_i) && eq_row_i == $past(eq_row_i));
    end
    if (!init && rst_ni) begin
      if (req_i) begin
        assume (!pend && word_valid(addr_i));
      end
      if ($past(rst_ni) && req_q && !ack_q) begin
        assume (req_i && we_i == req_held_q.we && addr_i == req_held_q.addr &&
                wdata_i == req_held_q.wdata);
      end
      if ($past(rst_ni) && ack_q) begin
        assume (!req_i);
      end
    end
  end

  always_comb begin
    tbl_req.req   = req_i;
    tbl_req.bank  = !active;
    tbl_req.we    = we_i;
    tbl_req.addr  = addr_i;
    tbl_req.wdata = wdata_i;
  end

  eul_cal_tbl u_tbl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tbl_req_i   (tbl_req),
      .tbl_rsp_o   (tbl_rsp),
      .copy_i      (copy_i),
      .copy_done_o (copy_done),
      .clear_done_o(clear_done),
      .mask_re_i   (row_valid_i),
      .mask_bank_i (row_bank),
      .mask_row_i  (row_i),
      .mask_o      (mask),
      .pu_re_i     (lag_valid_q[PuLag-1]),
      .pu_bank_i   (lag_bank_q[PuLag-1]),
      .pu_row_i    (lag_row_q[PuLag-1]),
      .pu_o        (pu)
  );

  // one watched word of both banks by the specification
  place_t watch;
  logic [1:0][31:0] value_q;
  logic [31:0] wvalue;
  logic mask_seen_q;
  logic mask_bank_seen_q;
  logic pu_seen_q;
  logic pu_bank_seen_q;
  logic copying_q;
  logic [NumTables-1:0][3:0] copied_row_q;

  assign watch = place_of(watch_i);
  assign wvalue = watch.pu ? {16'h0000, req_held_q.wdata[15:0]} : req_held_q.wdata;
  assign old_read = (row_valid_i && row_bank != active) ||
      (|(lag_valid_q & (lag_bank_q ^ {(PuLag + 1) {active}})));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_valid_q <= '0;
      lag_row_q <= '0;
      lag_bank_q <= '0;
      req_q <= 1'b0;
      ack_q <= 1'b0;
      req_held_q <= '0;
      value_q <= '0;
      mask_seen_q <= 1'b0;
      mask_bank_seen_q <= 1'b0;
      pu_seen_q <= 1'b0;
      pu_bank_seen_q <= 1'b0;
      copying_q <= 1'b0;
      copied_row_q <= '0;
    end else begin
      lag_valid_q <= {lag_valid_q[PuLag-1:0], row_valid_i};
      lag_row_q <= {lag_row_q[PuLag-1:0], row_i};
      lag_bank_q <= {lag_bank_q[PuLag-1:0], row_bank};
      req_q <= req_i;
      ack_q <= tbl_rsp.ack;
      req_held_q <= tbl_req;

      // writes land at their ack, and the copy gives the shadow the active word
      if (req_i && tbl_rsp.ack && we_i && addr_i == watch_i) begin
        value_q[!active] <= watch.pu ? {16'h0000, wdata_i[15:0]} : wdata_i;
      end
      if (copy_done) begin
        value_q[!active] <= value_q[active];
      end

      mask_seen_q <= clear_done && row_valid_i && !watch.pu && row_i == watch.row;
      mask_bank_seen_q <= row_bank;
      pu_seen_q <= clear_done && lag_valid_q[PuLag-1] && watch.pu && lag_row_q[PuLag-1] == watch.row;
      pu_bank_seen_q <= lag_bank_q[PuLag-1];
      copying_q <= (copying_q || copy_i) && !copy_done;
      for (int t = 0; t < NumTables; t++) begin
        if (u_tbl.copy_wr[t]) begin
          copied_row_q[t] <= u_tbl.pipe_row_q[t];
        end
      end
    end
  end

  // ram rows of a table and bank
  function automatic logic [TblRowW-1:0] ram_row(int t, int b, logic [3:0] row);
    case ({
      t[1:0], b[0]
    })
      3'b000:  return u_tbl.gen_tbl[0].gen_bank[0].u_ram.g_model.mem_q[row];
      3'b001:  return u_tbl.gen_tbl[0].gen_bank[1].u_ram.g_model.mem_q[row];
      3'b010:  return u_tbl.gen_tbl[1].gen_bank[0].u_ram.g_model.mem_q[row];
      3'b011:  return u_tbl.gen_tbl[1].gen_bank[1].u_ram.g_model.mem_q[row];
      3'b100:  return u_tbl.gen_tbl[2].gen_bank[0].u_ram.g_model.mem_q[row];
      default: return u_tbl.gen_tbl[2].gen_bank[1].u_ram.g_model.mem_q[row];
    endcase
  endfunction

  // one row of every table, any row, for the copy
  logic [NumTables-1:0] equal_rows;
  logic [1:0][31:0] stored;
  logic watch_copied;

  always_comb begin
    for (int t = 0; t < NumTables; t++) begin
      equal_rows[t] = ram_row(t, 0, eq_row_i) == ram_row(t, 1, eq_row_i);
    end
    for (int b = 0; b < 2; b++) begin
      stored[b] = word_in_row(watch, ram_row(32'(watch.table_idx), b, watch.row));
    end
    watch_copied = u_tbl.copy_done_q || u_tbl.copy_fin_q[watch.table_idx] ||
        (u_tbl.copy_act_q[watch.table_idx] && watch.row <= copied_row_q[watch.table_idx]);
  end

  always @(posedge clk_i) begin
    if (!init && rst_ni && $past(rst_ni)) begin
      // once the copy is done the shadow bank equals the active bank
      if (copy_done) begin
        assert (&equal_rows);
      end

      // table reads and pipeline reads return the word by the specification,
      // so a shadow write after a copy reads back and is used after the next swap
      if (tbl_rsp.ack && !req_held_q.we && req_held_q.addr == watch_i) begin
        assert (tbl_rsp.rdata == value_q[req_held_q.bank]);
      end
      if (mask_seen_q) begin
        assert (mask[32*watch.slot[2:0]+:32] == value_q[mask_bank_seen_q]);
      end
      if (pu_seen_q) begin
        assert (pu[watch.table_idx-1][16*watch.slot+:16] == value_q[pu_bank_seen_q][15:0]);
      end

      // unit state behind the checks
      if (u_tbl.clear_done_o) begin
        if (copying_q && watch_copied) begin
          assert (stored[!active] == value_q[active]);
          assert (stored[active] == value_q[active]);
        end else if (tbl_rsp.ack && req_held_q.we && req_held_q.addr == watch_i) begin
          assert (stored[req_held_q.bank] == wvalue);
          assert (stored[!req_held_q.bank] == value_q[!req_held_q.bank]);
        end else begin
          assert (stored == value_q);
        end
      end else begin
        assert (value_q == '0 && !pend && !copying_q && u_tbl.acc_state_q == 2'd0 &&
                !u_tbl.copy_pend_q && !u_tbl.copy_done_q && u_tbl.copy_act_q == '0 &&
                u_tbl.copy_fin_q == '0 && !active);
        assert (!u_tbl.clearing_q || watch.row >= u_tbl.clear_row_q || stored == '0);
      end
      assert (copying_q == (u_tbl.copy_pend_q || u_tbl.copy_done_q));
      assert (!copying_q || (pend && copied));
      assert (!(pend && copied) || copying_q || copy_done);
      for (int t = 0; t < NumTables; t++) begin
        if (u_tbl.copy_fin_q[t]) begin
          assert (equal_rows[t] && u_tbl.copy_pend_q && !u_tbl.copy_act_q[t]);
        end
        if (u_tbl.copy_act_q[t]) begin
          assert (u_tbl.copy_pend_q && u_tbl.pipe_re_q[t] && copied_row_q[t] != LastRow &&
                  u_tbl.pipe_row_q[t] == copied_row_q[t] + 1'b1);
          if (eq_row_i <= copied_row_q[t]) begin
            assert (equal_rows[t]);
          end
        end
        if (copying_q && u_tbl.pipe_re_q[t]) begin
          assert (u_tbl.pipe_bank_q[t] == active);
        end
      end
      if (u_tbl.copy_done_q) begin
        assert (&equal_rows);
      end
      if (copying_q) begin
        assert ((!prev_valid || prev_row == LastRow || crossing_bank == active) &&
                (lag_valid_q & (lag_bank_q ^ {(PuLag + 1) {active}})) == '0 &&
                old_gap >= 4'(OldBankGap));
      end
      if (!pend) begin
        assert ((lag_valid_q & (lag_bank_q ^ {(PuLag + 1) {active}})) == '0);
        assert (!prev_valid || crossing_bank == active);
      end
      assert (u_tbl.pipe_re_q == {lag_valid_q[PuLag], lag_valid_q[PuLag], prev_valid});
      for (int t = 1; t < NumTables; t++) begin
        if (lag_valid_q[PuLag]) begin
          assert (u_tbl.pipe_row_q[t] == lag_row_q[PuLag] && u_tbl.pipe_bank_q[t] == lag_bank_q[PuLag]);
        end
      end
      if (prev_valid) begin
        assert (u_tbl.pipe_row_q[0] == prev_row && u_tbl.pipe_bank_q[0] == crossing_bank &&
                32'(prev_row) < NumRows);
      end
      for (int i = 0; i <= PuLag; i++) begin
        if (lag_valid_q[i]) begin
          assert (32'(lag_row_q[i]) < NumRows);
        end
      end
      if (prev_valid) begin
        assert (lag_valid_q[0] && lag_row_q[0] == prev_row && lag_bank_q[0] == crossing_bank);
      end
      for (int i = 1; i <= PuLag; i++) begin
        if (lag_valid_q[i] && lag_row_q[i] != LastRow) begin
          assert (lag_valid_q[i-1] && lag_row_q[i-1] == lag_row_q[i] + 1'b1 &&
                  lag_bank_q[i-1] == lag_bank_q[i]);
        end
        if (lag_valid_q[i-1] && lag_row_q[i-1] != '0) begin
          assert (lag_valid_q[i] && lag_bank_q[i-1] == lag_bank_q[i]);
        end
      end
      if (u_tbl.acc_state_q != 2'd0) begin
        assert (!pend && req_held_q.req && req_held_q.bank == !active);
        assert (u_tbl.acc_bank_q == req_held_q.bank && u_tbl.acc_we_q == req_held_q.we &&
                u_tbl.acc_wdata_q == req_held_q.wdata && u_tbl.acc_hit_q);
        if (u_tbl.acc_state_q != 2'd3) begin
          assert (req_i && !tbl_rsp.ack);
        end
        if (req_held_q.addr == watch_i) begin
          assert (u_tbl.acc_tbl_q == watch.table_idx && u_tbl.acc_row_q == watch.row &&
                  u_tbl.acc_slot_q == (watch.pu ? watch.slot : {1'b0, watch.slot[2:0]}));
        end else begin
          assert (u_tbl.acc_tbl_q != watch.table_idx || u_tbl.acc_row_q != watch.row ||
                  u_tbl.acc_slot_q != (watch.pu ? watch.slot : {1'b0, watch.slot[2:0]}));
        end
      end
      assert (tbl_rsp.ack == (u_tbl.acc_state_q == 2'd3));
    end
  end

endmodule
