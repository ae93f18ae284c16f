`include "eul_assert.svh"

module csr_copy
  import eul_pkg::*;
  import eul_csr_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pwrite_i,
    input logic         [  ApbAddrW-1:0] paddr_i,
    input logic         [           2:0] pprot_i,
    input logic         [  ApbDataW-1:0] pwdata_i,
    input logic         [ApbDataW/8-1:0] pstrb_i,
    input tbl_rsp_t                      cal_tbl_rsp_i,
    input tbl_rsp_t                      gdl_tbl_rsp_i,
    input tbl_rsp_t                      bdt_tbl_rsp_i,
    input tbl_rsp_t                      spy_rsp_i,
    input tbl_rsp_t                      rate_rsp_i,
    input logic                          rate_ready_i,
    input logic                          cal_copy_done_i,
    input logic                          gdl_copy_done_i,
    input logic                          bdt_copy_done_i,
    input logic                          tables_ready_i,
    input tcs_status_t                   tcs_status_i,
    input lane_status_t [  NumLanes-1:0] lane_status_i,
    input logic                          lnk_ready_i,
    input logic                          derand_busy_i,
    input logic         [           3:0] records_i,
    input logic         [ BankWordW-1:0] watch_i
);

  // implemented bits and reset value of a bank register, from the register table
  function automatic logic [31:0] spec_mask(logic [BankWordW-1:0] word);
    logic [11:0] offset;
    offset = {word, 2'b00};
    if (offset == 12'h000) return 32'h0000_00FF;
    if (offset >= 12'h004 && offset <= 12'h050) return 32'h0000_FFFF;
    if (offset == 12'h060) return 32'h0000_03FF;
    if (offset == 12'h064) return 32'h0000_FFFF;
    if (offset == 12'h080) return 32'h0000_FFFF;
    if (offset >= 12'h084 && offset <= 12'h090) return 32'hFFFF_FFFF;
    if (offset == 12'h0A0) return 32'h0000_FFFF;
    if (offset >= 12'h0C0 && offset <= 12'h13C) return 32'hFFFF_FFFF;
    if (offset == 12'h140) return 32'h0003_FF7F;
    if (offset == 12'h144) return 32'h0000_FFFF;
    if (offset == 12'h148) return 32'hDF03_03FF;
    if (offset == 12'h14C) return 32'hFF03_FF7F;
    if (offset >= 12'h160 && offset <= 12'h16C) return 32'h0000_01FF;
    if (offset == 12'h170) return 32'h0000_FF7F;
    if (offset == 12'h174) return 32'h0000_FFFF;
    if (offset == 12'h180 || offset == 12'h184) return 32'hFFFF_FFFF;
    if (offset >= 12'h1A0 && offset <= 12'h1AC) return 32'h00FF_01FF;
    if (offset == 12'h1C0) return 32'h0000_1FFF;
    if (offset == 12'h1C4) return 32'h0000_00FF;
    return '0;
  endfunction

  function automatic logic [31:0] spec_reset(logic [BankWordW-1:0] word);
    logic [11:0] offset;
    offset = {word, 2'b00};
    if (offset == 12'h000) return 32'd4;
    if (offset >= 12'h004 && offset <= 12'h050) return 32'h0000_4040;
    if (offset == 12'h060) return 32'd8;
    if (offset == 12'h064) return 32'h0000_1008;
    if (offset == 12'h080 || offset == 12'h0A0) return 32'd16;
    if (offset >= 12'h0C0 && offset <= 12'h13C) return 32'hFFFF_FFFF;
    if (offset == 12'h140) return 32'h0000_0404;
    if (offset == 12'h144) return 32'h0000_2008;
    if (offset == 12'h148) return 32'h0200_03FF;
    if (offset == 12'h14C) return 32'h1000_0808;
    if (offset >= 12'h160 && offset <= 12'h16C) return 32'h0000_01FF;
    if (offset == 12'h170) return 32'h0000_0202;
    if (offset == 12'h174) return 32'd64;
    if (offset == 12'h1C0 || offset == 12'h1C4) return 32'd16;
    return '0;
  endfunction

  logic init_q = 1'b1;

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  tbl_req_t cal_tbl_req;
  tbl_req_t gdl_tbl_req;
  tbl_req_t bdt_tbl_req;
  logic copy;
  ctrl_t ctrl;
  logic rate_req;
  logic [RateWordW-1:0] rate_word;

  spy_req_t spy_req;

  eul_csr u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pprot_i        (pprot_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .cal_cfg_o      (),
      .egc_cfg_o      (),
      .jet_cfg_o      (),
      .sum_cfg_o      (),
      .trk_cfg_o      (),
      .muo_cfg_o      (),
      .tau_cfg_o      (),
      .gdl_cfg_o      (),
      .tcs_cfg_o      (),
      .cal_tbl_req_o  (cal_tbl_req),
      .cal_tbl_rsp_i  (cal_tbl_rsp_i),
      .gdl_tbl_req_o  (gdl_tbl_req),
      .gdl_tbl_rsp_i  (gdl_tbl_rsp_i),
      .bdt_tbl_req_o  (bdt_tbl_req),
      .bdt_tbl_rsp_i  (bdt_tbl_rsp_i),
      .spy_ctrl_o     (),
      .spy_status_i   ('0),
      .spy_req_o      (spy_req),
      .spy_rsp_i      (spy_rsp_i),
      .copy_o         (copy),
      .cal_copy_done_i(cal_copy_done_i),
      .gdl_copy_done_i(gdl_copy_done_i),
      .bdt_copy_done_i(bdt_copy_done_i),
      .tables_ready_i (tables_ready_i),
      .ctrl_o         (ctrl),
      .lane_en_o      (),
      .lane_err_clr_o (),
      .lane_status_i  (lane_status_i),
      .lnk_ready_i    (lnk_ready_i),
      .tcs_status_i   (tcs_status_i),
      .derand_busy_i  (derand_busy_i),
      .records_i      (records_i),
      .rate_req_o     (rate_req),
      .rate_word_o    (rate_word),
      .rate_rsp_i     (rate_rsp_i),
      .rate_ready_i   (rate_ready_i),
      .err_cnt_clear_o()
  );

  // apb requester, table units that answer only what was asked, and a swap
  // that flips the active bank once after each request, as eul_tcs applies it
  logic psel_q;
  logic penable_q;
  logic pready_q;
  logic pwrite_q;
  logic [ApbAddrW-1:0] paddr_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [ApbDataW/8-1:0] pstrb_q;
  logic bank_q;
  logic armed_q;
  logic copying_q;
  logic copy_end;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (spec_mask(watch_i) != '0);
    if (!init_q) begin
      assume (watch_i == $past(watch_i));
    end
    if (!init_q && rst_ni) begin
      if (penable_i) begin
        assume (psel_i && $past(rst_ni) && psel_q && (!penable_q || !pready_q));
      end
      if ($past(rst_ni) && psel_q && (!penable_q || !pready_q)) begin
        assume (psel_i && penable_i && pwrite_i == pwrite_q && paddr_i == paddr_q &&
                pwdata_i == pwdata_q && pstrb_i == pstrb_q);
      end
      assume (tcs_status_i.active_bank == (bank_q ^ tcs_status_i.swap_applied));
      if (tcs_status_i.swap_applied) begin
        assume (armed_q);
      end
      if (cal_copy_done_i || gdl_copy_done_i || bdt_copy_done_i) begin
        assume (copying_q);
      end
      if (cal_tbl_rsp_i.ack) begin
        assume (cal_tbl_req.req);
      end
      if (gdl_tbl_rsp_i.ack) begin
        assume (gdl_tbl_req.req);
      end
      if (bdt_tbl_rsp_i.ack) begin
        assume (bdt_tbl_req.req);
      end
      if (spy_rsp_i.ack) begin
        assume (spy_req.req);
      end
      if (rate_rsp_i.ack) begin
        assume (rate_req);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_q <= 1'b0;
      penable_q <= 1'b0;
      pready_q <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q <= '0;
      pwdata_q <= '0;
      pstrb_q <= '0;
      bank_q <= 1'b0;
      armed_q <= 1'b0;
      copying_q <= 1'b0;
    end else begin
      psel_q <= psel_i;
      penable_q <= penable_i;
      pready_q <= pready;
      pwrite_q <= pwrite_i;
      paddr_q <= paddr_i;
      pwdata_q <= pwdata_i;
      pstrb_q <= pstrb_i;
      bank_q <= tcs_status_i.active_bank;
      armed_q <= (armed_q && !tcs_status_i.swap_applied) || ctrl.swap_req;
      copying_q <= (copying_q || copy) && !copy_end;
    end
  end

  // one watched register of both banks by the specification: shadow writes
  // land, and the new active bank is copied into the shadow before the swap ends
  logic complete;
  logic pend;
  logic [1:0][31:0] value_q;
  logic [31:0] wmask;
  logic [31:0] wmerged;
  logic watch_write;
  logic watch_read;
  logic setup_watch_q;
  logic setup_check_q;
  logic [31:0] setup_want_q;
  logic active;

  // the reset value of the watched register
  logic reset_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b0;
    end else begin
      reset_seen_q <= 1'b1;
    end
  end

  logic [1:0][31:0] value;

  assign value = reset_seen_q ? value_q : {2{spec_reset(watch_i)}};

  assign complete = psel_i && penable_i && pready;
  assign pend = u_csr.swap_state_q != 2'd0;
  assign copy_end = u_csr.swap_state_q == 2'd3 &&
      &(u_csr.done_q | {cal_copy_done_i, gdl_copy_done_i, bdt_copy_done_i});
  assign active = tcs_status_i.active_bank;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{pstrb_i[b]}};
    end
    wmask   = wmask & spec_mask(watch_i);
    wmerged = (value[!active] & ~wmask) | (pwdata_i & wmask);
  end

  assign watch_write = complete && pwrite_i && !pslverr && paddr_i[15:12] == PageShadow &&
      paddr_i[11:2] == 10'(watch_i);
  assign watch_read = !pwrite_i && paddr_i[11:2] == 10'(watch_i) &&
      (paddr_i[15:12] == PageActive || paddr_i[15:12] == PageShadow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= '0;
      setup_watch_q <= 1'b0;
      setup_check_q <= 1'b0;
      setup_want_q <= '0;
    end else begin
      value_q <= value;
      if (watch_write) begin
        value_q[!active] <= wmerged;
      end
      if (copy_end) begin
        value_q[!active] <= value[active];
      end
      if (psel_i && !penable_i) begin
        setup_watch_q <= watch_read;
        setup_check_q <= paddr_i[15:12] == PageActive || u_csr.swap_state_q == 2'd0 ||
            u_csr.swap_state_q == 2'd1;
        setup_want_q <= value[paddr_i[15:12]==PageActive?active : !active];
      end
    end
  end


  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // from the copy to the end of the swap the banks are equal
      if (u_csr.swap_state_q == 2'd3) begin
        assert (u_csr.bank_words[0] == u_csr.bank_words[1]);
      end

      // reads of the watched register return it, from either window
      if ($past(rst_ni) && complete && setup_watch_q && setup_check_q && !pslverr) begin
        assert (prdata == setup_want_q);
      end

      // unit state behind the checks
      if (u_csr.swap_state_q == 2'd3) begin
        assert (u_csr.bank_words[!active][watch_i] == value[active]);
      end else begin
        assert (u_csr.bank_words[!active][watch_i] == value[!active]);
      end
      assert (u_csr.bank_words[active][watch_i] == value[active]);
      for (int b = 0; b < 2; b++) begin
        assert ((value[b] & ~spec_mask(watch_i)) == '0);
        for (int w = 0; w < NumBankWords; w++) begin
          assert ((u_csr.bank_words[b][w] & ~spec_mask(BankWordW'(w))) == '0);
        end
      end
      assert (!(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req) ||
              (!pend && psel_q && !pready_q));
      assert (!(cal_tbl_req.req && gdl_tbl_req.req) && !(cal_tbl_req.req && bdt_tbl_req.req) &&
              !(gdl_tbl_req.req && bdt_tbl_req.req));
      assert (!rate_req || (psel_q && !pready_q && paddr_q[15:12] == PageRate));
      assert (!rate_req || !(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req));
      assert (!(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req) ||
              (paddr_q[15:14] == 2'b01 && !u_csr.reg_access_q));
      assert (!pready || u_csr.reg_access_q || paddr_q[15:14] == 2'b01 ||
              paddr_q[15:12] == PageRate || paddr_q[15:12] == PageSpy);
      assert (!spy_req.req || (paddr_q[15:12] == PageSpy && !u_csr.reg_access_q && psel_q &&
                               !pready_q));
      assert (!spy_req.req || !(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req || rate_req));
      assert (!pready || (psel_q && (!penable_q || !pready_q)));
      assert (bank_q == active ^ tcs_status_i.swap_applied);
      assert (!armed_q || u_csr.swap_state_q == 2'd1);
      assert (!ctrl.swap_req || (u_csr.swap_state_q == 2'd1 && !armed_q));
      assert (copying_q == (u_csr.swap_state_q == 2'd3 && !copy));
      assert (!copy || u_csr.swap_state_q == 2'd3);
      if (u_csr.swap_state_q == 2'd1) begin
        assert (armed_q || ctrl.swap_req);
      end
      if (psel_i && penable_i && $past(rst_ni)) begin
        assert (setup_watch_q == watch_read);
      end
    end
  end

endmodule
