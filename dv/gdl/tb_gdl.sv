module tb_gdl;
  import eul_pkg::*;

  localparam int NumXings = 600;
  // streams run a few crossings past the checked ones, as they never stop in the chip
  localparam int RunXings = NumXings + 8;
  localparam int T0 = 6000;
  localparam int XingsA = 250;
  localparam int XingsB = 150;
  localparam int ClearXing = 125;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  eg_cat_list_t eg;
  jet_list_t jet;
  mu_list_t mu;
  sums_t sums;
  gdl_cfg_t [1:0] cfg;
  tbl_req_t req;
  tbl_rsp_t rsp;
  logic copy;
  logic copy_done;
  logic clear_done;
  logic ps_clear;
  algo_res_t algo;
  tvec_t tvec;

  eul_gdl dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .eg_i        (eg),
      .jet_i       (jet),
      .mu_i        (mu),
      .sums_i      (sums),
      .cfg_i       (cfg),
      .tbl_req_i   (req),
      .tbl_rsp_o   (rsp),
      .copy_i      (copy),
      .copy_done_o (copy_done),
      .clear_done_o(clear_done),
      .ps_clear_i  (ps_clear),
      .algo_o      (algo),
      .tvec_o      (tvec)
  );

  always #5 clk = ~clk;

  // tables as written, one image per bank
  logic [63:0] cond_img[2][128];
  logic [31:0] algo_img[2][256];

  // stimulus of every crossing
  tag_t tags[RunXings];
  eg_obj_t [NumEgSorted-1:0] egs[RunXings];
  jet_t [NumJetSorted-1:0] jets[RunXings];
  muon_t [NumMuSorted-1:0] mus[RunXings];
  sums_t sumv[RunXings];

  // prescale state of the reference, and clears applied before crossing n
  longint acc[64];
  bit clear_before[RunXings];

  int cyc = 0;
  int fails = 0;
  int algo_checked = 0;
  int vec_checked = 0;
  int passes = 0;
  int pres = 0;
  int accepts = 0;
  string case_fail[string];

  function automatic void fail(string name, string why);
    if (!case_fail.exists(name)) case_fail[name] = why;
    fails++;
  endfunction

  // reference for one condition
  function automatic bit cond_ref(int n, int i);
    logic [63:0] w;
    int kind, obj, thr, emin, emax, sel, minc, cnt;
    w = cond_img[tags[n].bank][i];
    kind = int'(w[2:0]);
    obj = int'(w[4:3]);
    thr = int'(w[20:5]);
    emin = int'(w[27:21]);
    emax = int'(w[34:28]);
    sel = int'(w[42:35]);
    minc = int'(w[46:43]);
    case (kind)
      0: return 0;
      3: return 1;
      2: return sumv[n].bits[w[7:3]];
      1: begin
        cnt = 0;
        if (obj == 0) begin
          for (int k = 0; k < NumEgSorted; k++) begin
            if (egs[n][k].cand.valid && int'(egs[n][k].cand.et) >= thr &&
                int'(egs[n][k].cand.eta) >= emin && int'(egs[n][k].cand.eta) <= emax &&
                ((sel >> int'(egs[n][k].cat)) & 1) == 1)
              cnt++;
          end
        end else if (obj == 1) begin
          for (int k = 0; k < NumJetSorted; k++) begin
            if (jets[n][k].valid && int'(jets[n][k].et) >= thr && int'(jets[n][k].eta) >= emin &&
                int'(jets[n][k].eta) <= emax)
              cnt++;
          end
        end else if (obj == 2) begin
          for (int k = 0; k < NumMuSorted; k++) begin
            if (mus[n][k].valid && int'(mus[n][k].pt) >= thr && int'(mus[n][k].eta) >= emin &&
                int'(mus[n][k].eta) <= emax && int'(mus[n][k].quality) >= (sel & 15) &&
                (mus[n][k].iso || ((sel >> 4) & 1) == 0))
              cnt++;
          end
        end
        return cnt >= minc;
      end
      default: return 0;
    endcase
  endfunction

  // reference for the algorithms of crossing n, updates the prescale state
  function automatic void algo_ref(int n, output logic [63:0] pre, output logic [63:0] post);
    bit c[128];
    for (int i = 0; i < 128; i++) c[i] = cond_ref(n, i);
    for (int a = 0; a < 64; a++) begin
      int b, idx;
      longint p;
      b = tags[n].bank;
      idx = {
        c[algo_img[b][4*a+1][6:0]],
        c[algo_img[b][4*a][30:24]],
        c[algo_img[b][4*a][22:16]],
        c[algo_img[b][4*a][14:8]],
        c[algo_img[b][4*a][6:0]]
      };
      pre[a] = algo_img[b][4*a+2][idx] & tags[n].trig_en;
      post[a] = 1'b0;
      p = longint'(algo_img[b][4*a+3][23:0]);
      if (pre[a] && p != 0) begin
        if (p < 256) p = 256;
        acc[a] = acc[a] + 256;
        if (acc[a] >= p) begin
          post[a] = 1'b1;
          acc[a] = acc[a] - p;
        end
      end
      post[a] = post[a] & cfg[b].algo_mask[a];
    end
  endfunction

  // random contents
  function automatic logic [63:0] rand_cond();
    logic [63:0] w;
    int r;
    w = {$urandom, $urandom};
    r = $urandom_range(0, 19);
    w[2:0] = r < 12 ? 3'd1 : r < 15 ? 3'd2 : r < 17 ? 3'd3 : r < 18 ? 3'd0 : 3'($urandom_range(4, 7));
    if (w[2:0] == 3'd1) begin
      w[4:3] = 2'($urandom_range(0, 3));
      w[20:5] = 16'($urandom_range(0, 300));
      w[27:21] = 7'($urandom_range(0, 4));
      w[34:28] = 7'($urandom_range(8, 80));
      w[46:43] = 4'($urandom_range(0, 5));
    end
    return w;
  endfunction

  function automatic logic [31:0] rand_scale();
    int r;
    r = $urandom_range(0, 9);
    case (r)
      0: return 32'h0;
      1: return 32'($urandom_range(1, 255));
      2: return 32'd256;
      3: return 32'd300;
      4: return 32'd512;
      5: return 32'd1000;
      6: return 32'h00FF_FFFF;
      default: return 32'($urandom_range(256, 3000)) | 32'hFF00_0000;
    endcase
  endfunction

  // table access
  task automatic tbl_access(input logic bank, input logic we, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited;
    @(posedge clk);
    req.req <= 1'b1;
    req.bank <= bank;
    req.we <= we;
    req.addr <= TblAddrW'(addr);
    req.wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!rsp.ack && waited < 200);
    if (!rsp.ack) fail("table_access", $sformatf("no ack for address 0x%0h", addr));
    rdata = rsp.rdata;
    req <= '0;
  endtask

  task automatic tbl_write(input logic bank, input int addr, input logic [31:0] wdata);
    logic [31:0] unused;
    tbl_access(bank, 1'b1, addr, wdata, unused);
    if (addr < 256) begin
      if (addr[0]) cond_img[bank][addr/2][63:32] = wdata & 32'h0000_7FFF;
      else cond_img[bank][addr/2][31:0] = wdata;
    end else begin
      algo_img[bank][addr-1024] = wdata & ((addr % 4 == 0) ? 32'h7F7F_7F7F : (addr % 4 == 1) ?
          32'h7F : (addr % 4 == 2) ? 32'hFFFF_FFFF : 32'h00FF_FFFF);
    end
  endtask

  task automatic tbl_check(input string name, input logic bank, input int addr);
    logic [31:0] got, exp;
    tbl_access(bank, 1'b0, addr, 32'h0, got);
    exp = (addr < 256) ? (addr[0] ? cond_img[bank][addr/2][63:32] : cond_img[bank][addr/2][31:0]) :
        algo_img[bank][addr-1024];
    if (got !== exp) fail(name, $sformatf("bank %0d word 0x%0h exp 0x%0h got 0x%0h", bank, addr, exp, got));
  endtask

  // crossing streams, inputs for the edge that samples cycle cyc+1
  function automatic int xing_at(int e, int t);
    if (e < T0 + t || (e - T0 - t) % 10 != 0) return -1;
    if ((e - T0 - t) / 10 >= RunXings) return -1;
    return (e - T0 - t) / 10;
  endfunction

  always @(posedge clk) begin
    int e, n;
    cyc <= cyc + 1;
    e = cyc + 1;
    eg.valid <= 1'b0;
    jet.valid <= 1'b0;
    mu.valid <= 1'b0;
    sums.valid <= 1'b0;
    // prescale clear between the prescale steps of two crossings
    ps_clear <= (e == T0 + 10 * ClearXing + 90);
    // copies once the old bank has drained, at two phases of the table reads
    copy <= (e == T0 + 10 * XingsA + 100) || (e == T0 + 10 * (XingsA + XingsB) + 173);
    n = xing_at(e, TMuSorted);
    if (n >= 0) begin
      mu.valid <= 1'b1;
      mu.tag <= tags[n];
      mu.mu <= mus[n];
    end
    n = xing_at(e, TJetSorted);
    if (n >= 0) begin
      jet.valid <= 1'b1;
      jet.tag <= tags[n];
      jet.jet <= jets[n];
    end
    n = xing_at(e, TSums);
    if (n >= 0) begin
      sums <= sumv[n];
      sums.valid <= 1'b1;
      sums.tag <= tags[n];
    end
    n = xing_at(e, TEgCat);
    if (n >= 0) begin
      eg.valid <= 1'b1;
      eg.tag <= tags[n];
      eg.eg <= egs[n];
    end
  end

  // checks at the sampling edge
  always @(posedge clk) begin
    int n;
    logic [63:0] pre, post;
    if (rst_n && tvec.valid && xing_at(cyc, TVector) < NumXings) begin
      n = xing_at(cyc, TVector);
      vec_checked++;
      if (n < 0) fail("vector_schedule", $sformatf("vector in cycle %0d", cyc));
      else if (tvec.tag != tags[n] || tvec.eg != egs[n] || tvec.jet != jets[n] ||
               tvec.mu != mus[n] || tvec.sums.bits != sumv[n].bits || tvec.sums.et != sumv[n].et ||
               tvec.sums.mht2 != sumv[n].mht2)
        fail("vector_content", $sformatf("crossing %0d", n));
    end
    if (rst_n && algo.valid && xing_at(cyc, TAlgo) < NumXings) begin
      n = xing_at(cyc, TAlgo);
      algo_checked++;
      if (n < 0) begin
        fail("algo_schedule", $sformatf("result in cycle %0d", cyc));
      end else begin
        if (clear_before[n]) for (int a = 0; a < 64; a++) acc[a] = 0;
        algo_ref(n, pre, post);
        pres += $countones(pre);
        passes += $countones(post);
        accepts += (post != 0);
        if (algo.tag != tags[n]) fail("algo_tag", $sformatf("crossing %0d", n));
        if (algo.pre != pre)
          fail(n < XingsA ? "algo_pre" : "algo_pre_after_copy", $sformatf(
               "crossing %0d exp %h got %h", n, pre, algo.pre));
        if (algo.post != post)
          fail(n < XingsA ? "algo_post" : "algo_post_after_copy", $sformatf(
               "crossing %0d exp %h got %h", n, post, algo.post));
        if (algo.final_or != (post != 0)) fail("final_or", $sformatf("crossing %0d", n));
      end
    end
  end

  initial begin
    logic [31:0] rd;
    int clear_wait;
    req = '0;
    ps_clear = 1'b0;
    cfg = '0;
    for (int a = 0; a < 64; a++) acc[a] = 0;

    // crossings: bank 0 first, then bank 1 from crossing XingsA, then bank 0 again
    for (int n = 0; n < RunXings; n++) begin
      tags[n].xnum = 12'(n);
      tags[n].first = 1'(n % 37 == 0);
      tags[n].bank = 1'(n >= XingsA && n < XingsA + XingsB);
      tags[n].trig_en = 1'($urandom_range(0, 9) != 0);
      clear_before[n] = 1'b0;
      for (int k = 0; k < NumEgSorted; k++) begin
        egs[n][k] = eg_obj_t'($urandom);
        egs[n][k].cat = eg_cat_e'($urandom_range(0, 2));
        egs[n][k].cand.valid = 1'($urandom_range(0, 3) != 0);
        egs[n][k].cand.et = 12'($urandom_range(0, 400));
      end
      for (int k = 0; k < NumJetSorted; k++) begin
        jets[n][k] = jet_t'($urandom);
        jets[n][k].valid = 1'($urandom_range(0, 3) != 0);
        jets[n][k].et = 16'($urandom_range(0, 400));
      end
      for (int k = 0; k < NumMuSorted; k++) begin
        mus[n][k] = muon_t'({$urandom, $urandom});
        mus[n][k].valid = 1'($urandom_range(0, 2) != 0);
        mus[n][k].eta = 7'($urandom_range(0, 79));
      end
      sumv[n] = sums_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    clear_before[ClearXing+1] = 1'b1;
    cfg[0].algo_mask = {$urandom, $urandom} | {$urandom, $urandom};
    cfg[1].algo_mask = {$urandom, $urandom} | {$urandom, $urandom};
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 128; i++) cond_img[b][i] = '0;
      for (int i = 0; i < 256; i++) algo_img[b][i] = '0;
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // a write in the first cycle after reset waits for the clear
    fork
      tbl_write(1'b1, 1024 + 2, 32'hDEAD_BEEF);
      begin
        @(posedge clk);
        if (clear_done) fail("clear", "clear done right after reset");
      end
    join
    clear_wait = 0;
    while (!clear_done && clear_wait < 100) begin
      @(posedge clk);
      clear_wait++;
    end
    if (!clear_done) fail("clear", "clear never finished");
    // one word of every row of both tables in both banks, RAMs start with random contents
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < 8; r++) begin
        tbl_check("clear", 1'(b), ($urandom_range(0, 15) << 4) | (r << 1) | $urandom_range(0, 1));
        tbl_check("clear", 1'(b), 1024 + (r << 5) + $urandom_range(3, 31));
      end
    end
    tbl_check("clear", 1'b1, 1024 + 2);
    if (!case_fail.exists("clear")) $display("TEST clear PASS");

    // load both banks before any crossing runs
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 128; i++) begin
        logic [63:0] w;
        w = rand_cond();
        tbl_write(1'(b), 2 * i, w[31:0]);
        tbl_write(1'(b), 2 * i + 1, w[63:32]);
      end
      for (int a = 0; a < 64; a++) begin
        tbl_write(1'(b), 1024 + 4 * a, $urandom);
        tbl_write(1'(b), 1024 + 4 * a + 1, $urandom);
        tbl_write(1'(b), 1024 + 4 * a + 2, $urandom);
        tbl_write(1'(b), 1024 + 4 * a + 3, rand_scale());
      end
    end
    for (int k = 0; k < 64; k++) begin
      tbl_check("table_readback", 1'(k % 2), $urandom_range(0, 255));
      tbl_check("table_readback", 1'(k % 2), 1024 + $urandom_range(0, 255));
    end
    if (!case_fail.exists("table_readback") && !case_fail.exists("table_access"))
      $display("TEST table_readback PASS");

    if (cyc > T0) fail("setup", "table load ran into the crossings");
    // bank 1 becomes active, copy it into bank 0 once bank 0 has drained
    while (!copy_done && cyc < T0 + 10 * XingsA + 160) @(posedge clk);
    if (!copy_done) fail("copy", "first copy never finished");
    cond_img[0] = cond_img[1];
    algo_img[0] = algo_img[1];
    for (int k = 0; k < 64; k++) begin
      tbl_check("copy", 1'b0, $urandom_range(0, 255));
      tbl_check("copy", 1'b0, 1024 + $urandom_range(0, 255));
    end
    // one change in the shadow after the copy, used when bank 0 is back
    tbl_write(1'b0, 1024 + 2, 32'hFFFF_FFFF);
    tbl_write(1'b0, 1024 + 3, 32'd512);
    tbl_write(1'b0, 14, 32'h0000_0003);

    // bank 0 is back, the second copy starts between the two tables' first rows
    while (!copy_done && cyc < T0 + 10 * (XingsA + XingsB) + 240) @(posedge clk);
    if (!copy_done) fail("copy", "second copy never finished");
    cond_img[1] = cond_img[0];
    algo_img[1] = algo_img[0];
    for (int k = 0; k < 64; k++) begin
      tbl_check("copy", 1'b1, $urandom_range(0, 255));
      tbl_check("copy", 1'b1, 1024 + $urandom_range(0, 255));
    end
    tbl_check("copy", 1'b1, 1024 + 3);
    tbl_check("copy", 1'b1, 14);
    if (!case_fail.exists("copy")) $display("TEST copy PASS");

    while (cyc < T0 + 10 * NumXings + 100) @(posedge clk);

    if (algo_checked != NumXings) fail("algo_count", $sformatf("%0d results", algo_checked));
    if (vec_checked != NumXings) fail("vector_count", $sformatf("%0d vectors", vec_checked));
    if (pres < 1000 || passes < 200 || accepts < 100)
      fail("stimulus", $sformatf("weak stimulus: pre %0d pass %0d accepts %0d", pres, passes, accepts));
    foreach (case_fail[name]) $display("TEST %s FAIL %s", name, case_fail[name]);
    begin
      string names[$] = '{"algo_pre", "algo_post", "algo_pre_after_copy", "algo_post_after_copy",
                         "algo_tag", "final_or", "algo_schedule", "vector_content",
                         "vector_schedule", "algo_count", "vector_count", "stimulus"};
      foreach (names[k]) if (!case_fail.exists(names[k])) $display("TEST %s PASS", names[k]);
    end
    $display("gdl: %0d results, %0d preliminary accepts, %0d passed, %0d crossings accepted",
             algo_checked, pres, passes, accepts);
    if (fails != 0) $fatal(1, "gdl: %0d failures", fails);
    $finish;
  end

endmodule
