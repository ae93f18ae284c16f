module muo_equiv
  import eul_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input lnk_row_t       lnk_row_i,
    input st_row_t        st_row_i,
    input muo_cfg_t [1:0] cfg_i
);

  localparam int unsigned CandWords = 2 * MuonsPerLane;

  muon_set_t gold_set;
  muon_set_t gate_set;

  eul_muo u_gold (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .lnk_row_i(lnk_row_i),
      .st_row_i (st_row_i),
      .cfg_i    (cfg_i),
      .set_o    (gold_set)
  );

  eul_muo_gate u_gate (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .lnk_row_i(lnk_row_i),
      .st_row_i (st_row_i),
      .cfg_i    (cfg_i),
      .set_o    (gate_set)
  );

  // input rules, as eul_muo asserts them
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  muo_equiv_rows u_lnk_rules (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_q),
      .valid_i(lnk_row_i.hdr.valid),
      .row_i  (lnk_row_i.hdr.row),
      .tag_i  (lnk_row_i.hdr.tag)
  );

  muo_equiv_rows u_st_rules (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (init_q),
      .valid_i(st_row_i.hdr.valid),
      .row_i  (st_row_i.hdr.row),
      .tag_i  (st_row_i.hdr.tag)
  );

  // a complete candidate set before the first super-tower row
  logic cand_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_seen_q <= 1'b0;
    end else if (lnk_row_i.hdr.valid && (lnk_row_i.hdr.row == RowW'(CandWords - 1))) begin
      cand_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (st_row_i.hdr.valid && (st_row_i.hdr.row == '0)) begin
      assume (cand_seen_q);
    end
  end

  // same power-up state
  always_comb begin
    if (init_q) begin
      assume (u_gold.lo_q == u_gate.lo_q);
      assume (u_gold.cand_q == u_gate.cand_q);
      assume (u_gold.sum_q == u_gate.sum_q);
      assume (u_gold.iso_acc_q == u_gate.iso_acc_q);
      assume (u_gold.code_q == u_gate.code_q);
      assume (u_gold.iso_thr_q == u_gate.iso_thr_q);
      assume (u_gold.near_q == u_gate.near_q);
      assume (u_gold.iso_q == u_gate.iso_q);
      assume (u_gold.set_mu_q == u_gate.set_mu_q);
    end
  end

  // first isolation sum of a row 0 since reset
  logic acc_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_ok_q <= 1'b0;
    end else if (u_gold.sum_valid_q && u_gold.sum_first_q) begin
      acc_ok_q <= 1'b1;
    end
  end

  always_comb begin
    if (!init_q) begin
      assert (gold_set == gate_set);

      // equal state, except for what the mutants may change before it is read
      assert (u_gold.lo_q == u_gate.lo_q);
      assert (u_gold.cand_q == u_gate.cand_q);
      assert (u_gold.set_tag_q == u_gate.set_tag_q);
      assert (u_gold.fill_set_q == u_gate.fill_set_q);
      assert (u_gold.done_any_q == u_gate.done_any_q);
      assert (u_gold.iso_set_q == u_gate.iso_set_q);
      assert (u_gold.sum_first_q == u_gate.sum_first_q);
      assert (u_gold.sum_q == u_gate.sum_q);
      assert (u_gold.dist_valid_q == u_gate.dist_valid_q);
      assert (u_gold.dist_set_q == u_gate.dist_set_q);
      assert (u_gold.code_q == u_gate.code_q);
      assert (u_gold.iso_thr_q == u_gate.iso_thr_q);
      assert (u_gold.near_q == u_gate.near_q);
      assert (u_gold.near_valid_q == u_gate.near_valid_q);
      assert (u_gold.near_set_q == u_gate.near_set_q);
      assert (u_gold.keep_valid_q == u_gate.keep_valid_q);
      assert (u_gold.keep_set_q == u_gate.keep_set_q);
      assert (u_gold.keep_q == u_gate.keep_q);
      assert (u_gold.iso_q == u_gate.iso_q);
      assert (u_gold.set_hdr_q == u_gate.set_hdr_q);
      assert (u_gold.set_mu_q == u_gate.set_mu_q);

      // the sums before the first row 0, and the set pointer before the first set
      if (acc_ok_q) begin
        assert (u_gold.sum_valid_q == u_gate.sum_valid_q);
        assert (u_gold.iso_acc_q == u_gate.iso_acc_q);
      end else begin
        assert (!u_gold.dist_valid_q && !u_gold.near_valid_q);
        assert (!(st_row_i.hdr.valid && (st_row_i.hdr.row >= RowW'(2))));
      end
      if (st_row_i.hdr.valid && (st_row_i.hdr.row == RowW'(1))) begin
        assert (u_gold.sum_valid_q && u_gold.sum_first_q);
      end
      if (u_gold.sum_first_q) begin
        assert (u_gold.sum_valid_q == u_gate.sum_valid_q);
      end
      if (u_gold.done_any_q) begin
        assert (u_gold.done_set_q == u_gate.done_set_q);
      end
      assert (cand_seen_q == u_gold.done_any_q);
    end
  end

  // whole crossings, before and after a reset in mid-crossing
  logic mid_reset_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      mid_reset_q <= 1'b0;
    end else if (!rst_ni && u_st_rules.valid_q) begin
      mid_reset_q <= 1'b1;
    end
  end

  always_comb begin
    if (!init_q) begin
      cover (gold_set.hdr.valid && gold_set.mu[0].valid && gold_set.mu[0].iso);
      cover (mid_reset_q && gold_set.hdr.valid && gold_set.mu[5].valid && !gold_set.mu[5].iso);
    end
  end

endmodule

// one row stream: low in reset, rows 0 to 9 on consecutive cycles with one tag, then a gap or row 0
module muo_equiv_rows
  import eul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,
    input logic valid_i,
    input row_t row_i,
    input tag_t tag_i
);

  localparam int unsigned LastRow = NumRows - 1;

  logic rst_q;
  logic valid_q;
  row_t row_q;
  tag_t tag_q;

  always_ff @(posedge clk_i) begin
    rst_q   <= rst_ni;
    valid_q <= valid_i;
    row_q   <= row_i;
    tag_q   <= tag_i;
  end

  always_comb begin
    if (!rst_ni) begin
      assume (!valid_i);
    end
    if (valid_i) begin
      assume (32'(row_i) < NumRows);
    end
    if (!init_i) begin
      if (!valid_q && valid_i) begin
        assume (row_i == '0);
      end
      if (rst_q && rst_ni && valid_q) begin
        if (32'(row_q) != LastRow) begin
          assume (valid_i && (row_i == row_q + 1'b1) && (tag_i == tag_q));
        end else begin
          assume (!valid_i || (row_i == '0));
        end
      end
    end
  end

endmodule
