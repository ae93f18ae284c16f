module swap_gdl_copy
  import eul_pkg::*;
  import eul_gdl_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  rd_req_i,
    input logic [TblRowIdxW-1:0] rd_row_i,
    input logic                  swap_i,
    input logic                  copy_i,
    input logic                  acc_req_i,
    input logic                  acc_we_i,
    input logic [TblRowIdxW-1:0] acc_row_i,
    input logic                  acc_word_i,
    input logic [          31:0] wdata_i,
    input logic [TblRowIdxW-1:0] watch_row_i,
    input logic                  watch_word_i
);

  // two words a row stand for the wide rows of the product, every bit of which
  // the unit moves alike
  localparam int unsigned Width = 64;
  localparam int unsigned OldBankGap = 4;
  localparam logic [TblRowIdxW-1:0] LastRow = TblRowIdxW'(TblRows - 1);

  logic rd_valid;
  logic [TblRowIdxW-1:0] rd_row;
  logic [Width-1:0] rd_data;
  logic acc_valid;
  logic [Width-1:0] acc_row;
  logic [Width-1:0] acc_wrow;
  logic copy_done;
  logic clear_done;

  // rows of a crossing as eul_gdl requests them, swaps and copies, and the
  // held access
  logic init;
  logic active;
  logic rd_bank;
  logic crossing_bank;
  logic prev_req;
  logic [TblRowIdxW-1:0] prev_row;
  logic pend;
  logic copied;
  logic [2:0] old_gap;
  logic old_read;
  logic acc_req_q;
  logic ack_q;
  logic ack;
  logic ack_prev_q;
  logic acc_we_q;
  logic [TblRowIdxW-1:0] acc_row_q;
  logic acc_word_q;
  logic [31:0] wdata_q;

  assign ack = ack_q;

  swap_schedule #(
      .RowW      (TblRowIdxW),
      .Rows      (TblRows),
      .GapW      (3),
      .OldBankGap(OldBankGap)
  ) u_schedule (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .row_valid_i    (rd_req_i),
      .row_i          (rd_row_i),
      .swap_i         (swap_i),
      .copy_i         (copy_i),
      .access_busy_i  (acc_req_i || acc_req_q),
      .clear_done_i   (clear_done),
      .copy_done_i    (copy_done),
      .old_read_i     (old_read),
      .init_o         (init),
      .active_o       (active),
      .row_bank_o     (rd_bank),
      .crossing_bank_o(crossing_bank),
      .prev_valid_o   (prev_req),
      .prev_row_o     (prev_row),
      .pend_o         (pend),
      .copied_o       (copied),
      .old_gap_o      (old_gap)
  );

  always @(posedge clk_i) begin
    if (!init) begin
      assume (watch_row_i == $past(watch_row_i) && watch_word_i == $past(watch_word_i));
    end
    if (!init && rst_ni) begin
      if (acc_req_i) begin
        assume (!pend);
      end
      if ($past(rst_ni) && acc_req_q && !ack_prev_q) begin
        assume (acc_req_i && acc_we_i == acc_we_q && acc_row_i == acc_row_q &&
                acc_word_i == acc_word_q && wdata_i == wdata_q);
      end
      if ($past(rst_ni) && ack_prev_q) begin
        assume (!acc_req_i);
      end
    end
  end

  // the access writes back the row it read with one word replaced, as eul_gdl does
  always_comb begin
    acc_wrow = acc_row;
    acc_wrow[32*acc_word_i+:32] = wdata_i;
  end

  eul_gdl_tbl #(
      .Width(Width)
  ) u_tbl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_req_i    (rd_req_i),
      .rd_row_i    (rd_row_i),
      .rd_bank_i   (rd_bank),
      .rd_valid_o  (rd_valid),
      .rd_row_o    (rd_row),
      .rd_data_o   (rd_data),
      .acc_req_i   (acc_req_i),
      .acc_bank_i  (!active),
      .acc_we_i    (acc_we_i),
      .acc_row_i   (acc_row_i),
      .acc_valid_o (acc_valid),
      .acc_row_o   (acc_row),
      .acc_wrow_i  (acc_wrow),
      .copy_i      (copy_i),
      .copy_done_o (copy_done),
      .clear_done_o(clear_done)
  );

  // one watched word of both banks by the specification
  logic [1:0][31:0] value_q;
  logic [1:0] read_bank_q;
  logic copying_q;
  logic copy_begun_q;
  logic [TblRowIdxW-1:0] copied_row_q;
  logic [TblRowIdxW-1:0] copy_read_row_q;
  logic read_seen_q;

  assign old_read = (rd_req_i && rd_bank != active) ||
      (u_tbl.rd_en_q && u_tbl.rd_bank_now_q != active) || (rd_valid && read_bank_q[0] != active);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_req_q <= 1'b0;
      ack_q <= 1'b0;
      ack_prev_q <= 1'b0;
      acc_we_q <= 1'b0;
      acc_row_q <= '0;
      acc_word_q <= 1'b0;
      wdata_q <= '0;
      value_q <= '0;
      read_bank_q <= '0;
      copying_q <= 1'b0;
      copy_begun_q <= 1'b0;
      copied_row_q <= '0;
      copy_read_row_q <= '0;
      read_seen_q <= 1'b0;
    end else begin
      acc_req_q <= acc_req_i;
      ack_q <= acc_valid;
      ack_prev_q <= ack;
      acc_we_q <= acc_we_i;
      acc_row_q <= acc_row_i;
      acc_word_q <= acc_word_i;
      wdata_q <= wdata_i;
      read_bank_q <= {read_bank_q[0], u_tbl.rd_bank_now_q};

      // writes land at their answer, and the copy gives the shadow the active word
      if (ack && acc_req_i && acc_we_i && acc_row_i == watch_row_i && acc_word_i == watch_word_i) begin
        value_q[!active] <= wdata_i;
      end
      if (copy_done) begin
        value_q[!active] <= value_q[active];
      end

      read_seen_q <= clear_done && u_tbl.rd_en_q && u_tbl.rd_row_now_q == watch_row_i;
      copying_q   <= (copying_q || copy_i) && !copy_done;
      if (copy_i || copy_done) begin
        copy_begun_q <= 1'b0;
      end else if (u_tbl.copy_write) begin
        copy_begun_q <= 1'b1;
        copied_row_q <= rd_row;
      end
      if (u_tbl.rd_copy) begin
        copy_read_row_q <= u_tbl.rd_row_now_q;
      end
    end
  end

  function automatic logic [Width-1:0] ram_row(logic bank, logic [TblRowIdxW-1:0] row);
    return u_tbl.u_ram.g_model.mem_q[{bank, row}];
  endfunction

  logic [TblRows-1:0] row_equal;
  logic [1:0][31:0] stored;
  logic watch_copied;

  always_comb begin
    for (int r = 0; r < TblRows; r++) begin
      row_equal[r] = ram_row(1'b0, TblRowIdxW'(r)) == ram_row(1'b1, TblRowIdxW'(r));
    end
    for (int b = 0; b < 2; b++) begin
      logic [Width-1:0] row;
      row = ram_row(b[0], watch_row_i);
      stored[b] = row[32*watch_word_i+:32];
    end
    watch_copied = u_tbl.copy_done_q || (copy_begun_q && watch_row_i <= copied_row_q);
  end

  always @(posedge clk_i) begin
    if (!init && rst_ni && $past(rst_ni)) begin
      // once the copy is done the shadow bank equals the active bank
      if (copy_done) begin
        assert (&row_equal);
      end

      // access reads and pipeline reads return the word by the specification,
      // so a shadow write after a copy reads back and is used after the next swap
      if (acc_valid && !acc_we_i && acc_row_i == watch_row_i) begin
        assert (acc_row[32*watch_word_i+:32] == value_q[!active]);
      end
      if (read_seen_q) begin
        assert (rd_valid && rd_row == watch_row_i);
        assert (rd_data[32*watch_word_i+:32] == value_q[read_bank_q[0]]);
      end

      // unit state behind the checks
      if (u_tbl.clear_done_q) begin
        if (copying_q && watch_copied) begin
          assert (stored[!active] == value_q[active]);
          assert (stored[active] == value_q[active]);
        end else if (ack && acc_we_q && acc_row_q == watch_row_i && acc_word_q == watch_word_i) begin
          assert (stored[!active] == wdata_q);
          assert (stored[active] == value_q[active]);
        end else begin
          assert (stored == value_q);
        end
      end else begin
        assert (value_q == '0 && !pend && !copying_q && u_tbl.acc_state_q == '0);
        assert (u_tbl.clear_word_q == '1 && u_tbl.copy_word_q == '0);
        assert (!u_tbl.ram_we_q || u_tbl.ram_waddr_q == u_tbl.clear_addr_q);
        for (int b = 0; b < 2; b++) begin
          if ({b[0], watch_row_i} < u_tbl.clear_addr_q) begin
            assert (stored[b] == '0);
          end
        end
      end
      if (u_tbl.clear_done_q) begin
        assert (u_tbl.clear_word_q == '0 && u_tbl.clear_addr_q == '0);
      end
      assert (copying_q == (u_tbl.copy_arm_q || u_tbl.copy_run_q || u_tbl.rd_copy_q ||
                            u_tbl.copy_done_q));
      assert (!copying_q || (pend && copied));
      assert (!(pend && copied) || copying_q || copy_done);
      if (copying_q) begin
        assert ((!u_tbl.rd_en_q || u_tbl.rd_bank_now_q == active) &&
                (!prev_req || prev_row == LastRow || crossing_bank == active) &&
                (!rd_valid || read_bank_q[0] == active) && old_gap >= 3'(OldBankGap));
        assert (u_tbl.acc_state_q == '0 && !acc_req_q);
      end
      if (u_tbl.copy_arm_q) begin
        assert (!u_tbl.copy_run_q && !u_tbl.rd_copy_q && !copy_begun_q);
      end
      if (u_tbl.copy_run_q) begin
        assert (u_tbl.rd_en_q && u_tbl.rd_row_now_q == copy_read_row_q + 1'b1 &&
                copy_read_row_q != LastRow);
      end
      if (u_tbl.rd_copy_q && rd_valid) begin
        assert (rd_row == copy_read_row_q && !u_tbl.copy_arm_q);
        assert (rd_row == '0 || (copy_begun_q && rd_row == copied_row_q + 1'b1));
        assert (u_tbl.ram_we_q && u_tbl.ram_waddr_q == {!active, rd_row} &&
                u_tbl.copy_word_q == '1 && u_tbl.clear_word_q == '0);
        assert (u_tbl.u_ram.g_model.rdata_q == ram_row(active, rd_row));
      end
      if (u_tbl.rd_copy_q && !rd_valid) begin
        assert (1'b0);
      end
      if (copy_begun_q && !u_tbl.copy_done_q) begin
        assert (copying_q && !u_tbl.copy_arm_q);
        for (int r = 0; r < TblRows; r++) begin
          if (TblRowIdxW'(r) <= copied_row_q) begin
            assert (row_equal[r]);
          end
        end
      end
      if (u_tbl.copy_done_q) begin
        assert (&row_equal && copy_begun_q && copied_row_q == LastRow);
      end
      if (copying_q && !copy_begun_q) begin
        assert (!u_tbl.copy_done_q);
      end
      if (u_tbl.ram_we_q && u_tbl.clear_done_q && !(u_tbl.rd_copy_q && rd_valid)) begin
        assert (u_tbl.acc_state_q == 3'd3 && acc_we_i && acc_req_i &&
                u_tbl.ram_waddr_q == {!active, acc_row_i});
      end
      if (u_tbl.acc_state_q == 3'd3 || u_tbl.acc_state_q == 3'd4) begin
        assert (acc_req_q && acc_we_q == acc_we_i && acc_row_q == acc_row_i);
      end
      if (u_tbl.acc_state_q == 3'd3) begin
        assert (u_tbl.ram_we_q == acc_we_i && u_tbl.u_ram.g_model.rdata_q ==
                ram_row(!active, acc_row_i) && u_tbl.copy_word_q == '0);
      end
      if (u_tbl.acc_state_q == 3'd2) begin
        assert (u_tbl.ram_re_q && u_tbl.ram_raddr_q == {!active, acc_row_i} && !u_tbl.ram_we_q);
      end
      if (u_tbl.acc_state_q != '0 && u_tbl.acc_state_q != 3'd4) begin
        assert (acc_req_i && !ack);
      end
      assert (ack == (u_tbl.acc_state_q == 3'd4));
      assert (u_tbl.acc_state_q <= 3'd4);
      if (rd_valid && $past(u_tbl.clear_done_q)) begin
        assert (u_tbl.u_ram.g_model.rdata_q == ram_row(read_bank_q[0], rd_row));
      end
      if (u_tbl.rd_en_q) begin
        assert (u_tbl.ram_re_q && u_tbl.ram_raddr_q == {u_tbl.rd_bank_now_q, u_tbl.rd_row_now_q});
        assert (prev_req && prev_row == u_tbl.rd_row_now_q && crossing_bank == u_tbl.rd_bank_now_q);
      end
      if (!pend) begin
        assert (!u_tbl.rd_en_q || u_tbl.rd_bank_now_q == active);
        assert (!rd_valid || read_bank_q[0] == active);
        assert (!prev_req || crossing_bank == active);
      end
      assert (u_tbl.rd_en_q == prev_req);
      assert (rd_valid == $past(u_tbl.rd_en_q));
    end
  end

endmodule
