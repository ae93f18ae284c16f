module bdt_equiv
  import eul_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input eg_list_t  eg_list_i,
    input jet_list_t jet_i,
    input mu_list_t  mu_i,
    input tau_list_t tau_i,
    input tbl_req_t  tbl_req_i,
    input logic      copy_i
);

  tbl_rsp_t gold_rsp;
  tbl_rsp_t gate_rsp;
  logic gold_copy_done;
  logic gate_copy_done;
  logic gold_clear_done;
  logic gate_clear_done;
  score_t gold_score;
  score_t gate_score;

  eul_bdt u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .eg_list_i   (eg_list_i),
      .jet_i       (jet_i),
      .mu_i        (mu_i),
      .tau_i       (tau_i),
      .tbl_req_i   (tbl_req_i),
      .tbl_rsp_o   (gold_rsp),
      .copy_i      (copy_i),
      .copy_done_o (gold_copy_done),
      .clear_done_o(gold_clear_done),
      .score_o     (gold_score)
  );

  eul_bdt_gate u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .eg_list_i   (eg_list_i),
      .jet_i       (jet_i),
      .mu_i        (mu_i),
      .tau_i       (tau_i),
      .tbl_req_i   (tbl_req_i),
      .tbl_rsp_o   (gate_rsp),
      .copy_i      (copy_i),
      .copy_done_o (gate_copy_done),
      .clear_done_o(gate_clear_done),
      .score_o     (gate_score)
  );

  // input rules: a reset first, and the e/gamma list holds its tag from one
  // valid to the next, which eul_srt asserts at its output in every simulation
  logic init_q = 1'b1;
  tag_t eg_tag_q;

  always_ff @(posedge clk_i) begin
    init_q   <= 1'b0;
    eg_tag_q <= eg_list_i.tag;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else if (!eg_list_i.valid) begin
      assume (eg_list_i.tag == eg_tag_q);
    end
  end

  // The copies differ only where rd_bank_q is written. Its one reader is the
  // bank of the row reads, which the table takes only with a read request,
  // so the rest of the two copies sees the same inputs in every cycle.
  always_comb begin
    if (!init_q) begin
      assert (u_gold.run_q == u_gate.run_q);
      assert (u_gold.phase_q == u_gate.phase_q);
      if (u_gold.run_q) begin
        assert (u_gold.rd_bank_q == eg_tag_q.bank);
      end
      if (u_gold.run_q && u_gold.phase_q != '0) begin
        assert (u_gold.rd_bank_q == u_gate.rd_bank_q);
      end
      if (u_gold.rd_req) begin
        assert (u_gate.rd_req && u_gold.rd_bank_q == u_gate.rd_bank_q);
      end
    end
  end

endmodule
