module rate_wrap
  import eul_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                decide_i,
    input logic [NumAlgos-1:0] pre_i,
    input logic [NumAlgos-1:0] pass_i,
    input logic                clear_i,
    input logic                rd_req_i,
    input logic [         6:0] rd_word_i,
    input logic [         6:0] watch_a_i,
    input logic [         6:0] watch_b_i
);

  localparam int unsigned CountW = 32;
  localparam int unsigned NumWords = 2 * NumAlgos;
  localparam int unsigned WordW = $clog2(NumWords);
  localparam int unsigned SlotW = 4;
  localparam int unsigned RowW = WordW - SlotW;
  localparam int unsigned PhaseW = $clog2(CyclesPerXing);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(CyclesPerXing - 1);
  localparam logic [PhaseW-1:0] FirstRowPhase = PhaseW'(2);
  localparam logic [CountW-1:0] CountMax = '1;

  // two counters watched, anywhere in the map, possibly in one row
  logic [WordW-1:0] watch_a;
  logic [WordW-1:0] watch_b;

  assign watch_a = watch_a_i;
  assign watch_b = watch_b_i;

  logic init_q = 1'b1;

  logic rd_ack;
  logic [CountW-1:0] rd_data;
  logic ready;

  eul_tcs_rate u_rate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .decide_i (decide_i),
      .pre_i    (pre_i),
      .pass_i   (pass_i),
      .clear_i  (clear_i),
      .rd_req_i (rd_req_i),
      .rd_word_i(rd_word_i),
      .rd_ack_o (rd_ack),
      .rd_data_o(rd_data),
      .ready_o  (ready)
  );

  // decisions every ten cycles once the clear after reset is done, and reads
  // held until their ack and dropped after it, as from eul_tcs and eul_csr
  logic dec_seen_q;
  logic [PhaseW-1:0] dec_gap_q;
  logic rd_req_q;
  logic rd_ack_q;
  logic [WordW-1:0] rd_word_q;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (watch_a != watch_b);
    if (!init_q) begin
      assume (watch_a == $past(watch_a) && watch_b == $past(watch_b));
    end
    if (!init_q && rst_ni) begin
      if (dec_seen_q) begin
        assume (decide_i == (dec_gap_q == LastPhase));
      end else if (decide_i) begin
        assume (ready);
      end
      if ($past(rst_ni) && rd_req_q && !rd_ack_q) begin
        assume (rd_req_i && rd_word_i == rd_word_q);
      end
      if ($past(rst_ni) && rd_ack_q) begin
        assume (!rd_req_i);
      end
    end
  end

  // the counts by the specification: a crossing counts when its L1A is issued
  // (the cycle after its decision), and a clear taken in cycle x keeps crossings
  // from x + 1 and zeroes reads set up from cycle x
  logic l1a_q;
  logic l1a_prev_q;
  logic seen_q;
  logic [1:0] inc_q;
  logic [1:0][CountW-1:0] count_q;
  logic [1:0][CountW-1:0] count_prev_q;
  logic clear_prev_q;
  logic [1:0] inc_now;
  logic [WordW-1:0] watch[2];
  logic rd_new;
  logic rd_watch_q;
  logic rd_which_q;
  logic [CountW-1:0] rd_want_q;

  assign watch[0] = watch_a;
  assign watch[1] = watch_b;
  assign rd_new   = rd_req_i && !rd_req_q;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      inc_now[w] = watch[w][0] ? pass_i[watch[w][WordW-1:1]] : pre_i[watch[w][WordW-1:1]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_seen_q <= 1'b0;
      dec_gap_q <= '0;
      rd_req_q <= 1'b0;
      rd_ack_q <= 1'b0;
      rd_word_q <= '0;
      l1a_q <= 1'b0;
      l1a_prev_q <= 1'b0;
      seen_q <= 1'b0;
      inc_q <= '0;
      count_q <= '0;
      count_prev_q <= '0;
      clear_prev_q <= 1'b0;
      rd_watch_q <= 1'b0;
      rd_which_q <= 1'b0;
      rd_want_q <= '0;
    end else begin
      if (decide_i) begin
        dec_seen_q <= 1'b1;
        dec_gap_q  <= '0;
        inc_q      <= inc_now;
      end else begin
        dec_gap_q <= (dec_gap_q == LastPhase) ? '0 : dec_gap_q + 1'b1;
      end
      rd_req_q <= rd_req_i;
      rd_ack_q <= rd_ack;
      rd_word_q <= rd_word_i;
      l1a_q <= decide_i;
      l1a_prev_q <= l1a_q;
      seen_q <= seen_q || l1a_q;
      for (int w = 0; w < 2; w++) begin
        if (clear_i) begin
          count_q[w] <= '0;
        end else if (l1a_q) begin
          count_q[w] <= count_q[w] + CountW'(inc_q[w]);
        end
      end
      count_prev_q <= count_q;
      clear_prev_q <= clear_i;
      if (rd_new) begin
        rd_watch_q <= rd_word_i == watch_a || rd_word_i == watch_b;
        rd_which_q <= rd_word_i == watch_b;
        rd_want_q  <= clear_prev_q ? '0 : count_prev_q[rd_word_i==watch_b];
      end
    end
  end

  // counts held in the counter ram, with the update of the latest crossing
  // still to come for rows not yet rewritten
  logic [1:0][CountW-1:0] stored;
  logic [1:0][CountW-1:0] effective;
  logic [1:0] row_ahead;
  logic [1:0] row_writing;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      stored[w] = u_rate.u_ram.g_model.mem_q[watch[w][WordW-1-:RowW]][CountW*watch[w][SlotW-1:0]+:CountW];
      row_ahead[w] = u_rate.seen_q && !u_rate.l1a_q && u_rate.phase_q != '0 &&
          u_rate.phase_q <= FirstRowPhase + PhaseW'(watch[w][WordW-1-:RowW]);
      row_writing[w] = u_rate.upd_q && u_rate.upd_row_q == watch[w][WordW-1-:RowW];
      if (row_ahead[w]) begin
        effective[w] = (u_rate.cur_zero_q ? '0 : stored[w]) + CountW'(u_rate.cur_inc_q[watch[w]]);
      end else if (row_writing[w]) begin
        effective[w] = (u_rate.upd_zero_q[watch[w][SlotW-1:0]] ? '0 : stored[w]) +
            CountW'(u_rate.upd_inc_q[watch[w][SlotW-1:0]]);
      end else begin
        effective[w] = stored[w];
      end
    end
  end

  // neighbours in the row of a counter that wraps
  logic wrap_write_q;
  logic keep_b_q;
  logic [CountW-1:0] stored_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_write_q <= 1'b0;
      keep_b_q <= 1'b0;
      stored_b_q <= '0;
    end else begin
      wrap_write_q <= row_writing[0] && stored[0] == CountMax &&
          !u_rate.upd_zero_q[watch_a[SlotW-1:0]] && u_rate.upd_inc_q[watch_a[SlotW-1:0]];
      keep_b_q <= row_writing[1] && !u_rate.upd_zero_q[watch_b[SlotW-1:0]] &&
          !u_rate.upd_inc_q[watch_b[SlotW-1:0]];
      stored_b_q <= stored[1];
    end
  end

  always @(posedge clk_i) begin
    if (!init_q && rst_ni && $past(rst_ni)) begin
      // every read of a watched counter returns its count modulo 2^32
      if (rd_ack && rd_watch_q) begin
        assert (rd_data == rd_want_q);
      end

      // a counter at 2^32 - 1 that counts stores 0, and its neighbours keep theirs
      if (wrap_write_q) begin
        assert (stored[0] == '0);
        if (keep_b_q) begin
          assert (stored[1] == stored_b_q);
        end
      end

      // ram and schedule state against the counts
      for (int w = 0; w < 2; w++) begin
        if (!u_rate.clear_done_q) begin
          assert (count_q[w] == '0 && !u_rate.upd_q && !dec_seen_q && !l1a_q && !seen_q);
          assert (&u_rate.upd_zero_q && u_rate.upd_inc_q == '0);
          if (watch[w][WordW-1-:RowW] < u_rate.clear_row_q) begin
            assert (stored[w] == '0);
          end
        end else if (u_rate.pend_q) begin
          assert (count_q[w] == '0);
        end else begin
          assert (count_q[w] == effective[w]);
        end
      end
      if (clear_prev_q) begin
        assert (count_q == '0);
      end else begin
        for (int w = 0; w < 2; w++) begin
          assert (count_q[w] == count_prev_q[w] + CountW'(l1a_prev_q && inc_q[w]));
        end
      end
      assert (!l1a_prev_q || dec_gap_q == PhaseW'(1));
      if (u_rate.rd_state_q != '0) begin
        assert (rd_watch_q == (rd_word_q == watch_a || rd_word_q == watch_b));
        assert (rd_which_q == (rd_word_q == watch_b));
        if (rd_watch_q) begin
          if (u_rate.rd_zero_q || !u_rate.clear_done_q) begin
            assert (rd_want_q == '0);
          end else if (u_rate.rd_state_q == 2'd1 && u_rate.seen_q && u_rate.phase_q == PhaseW'(1)) begin
            assert (rd_want_q == stored[rd_which_q]);
          end else if (u_rate.rd_state_q == 2'd1) begin
            assert (rd_want_q == effective[rd_which_q]);
          end else if (u_rate.rd_state_q == 2'd2) begin
            assert (rd_want_q == u_rate.ram_rdata[CountW*u_rate.rd_slot_q+:CountW]);
          end
        end
      end
      assert (u_rate.seen_q == seen_q);
      assert (!seen_q || dec_seen_q);
      assert (u_rate.l1a_q == l1a_q);
      assert (u_rate.clear_q == clear_prev_q);
      assert (!dec_seen_q || ready);
      assert (dec_gap_q <= LastPhase);
      if (seen_q) begin
        assert (u_rate.phase_q == dec_gap_q);
      end
      assert (u_rate.seen_q || !u_rate.upd_q);
      if (u_rate.upd_q) begin
        assert (u_rate.upd_row_q == RowW'(u_rate.phase_q == '0 ? 4'(CyclesPerXing - 3) :
                                           4'(u_rate.phase_q - 3)));
        assert (u_rate.phase_q == '0 || u_rate.phase_q >= PhaseW'(3));
      end
      assert (rd_req_q == (u_rate.rd_state_q != '0 || rd_ack_q));
      if (u_rate.rd_state_q != '0) begin
        assert (rd_word_q[WordW-1-:RowW] == u_rate.rd_row_q &&
                rd_word_q[SlotW-1:0] == u_rate.rd_slot_q);
      end
      assert (rd_ack == (u_rate.rd_state_q == 2'd3));
      if (rd_ack) begin
        assert (rd_req_i);
      end
    end
  end

endmodule
