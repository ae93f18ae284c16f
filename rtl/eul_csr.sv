`include "eul_assert.svh"

module eul_csr
  import eul_pkg::*;
  import eul_csr_pkg::*;
(
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on the reset as well
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic         [  ApbAddrW-1:0] paddr_i,
    input  logic         [           2:0] pprot_i,
    input  logic         [  ApbDataW-1:0] pwdata_i,
    input  logic         [ApbDataW/8-1:0] pstrb_i,
    output logic         [  ApbDataW-1:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output cal_cfg_t     [           1:0] cal_cfg_o,
    output egc_cfg_t     [           1:0] egc_cfg_o,
    output jet_cfg_t     [           1:0] jet_cfg_o,
    output sum_cfg_t     [           1:0] sum_cfg_o,
    output trk_cfg_t     [           1:0] trk_cfg_o,
    output muo_cfg_t     [           1:0] muo_cfg_o,
    output tau_cfg_t     [           1:0] tau_cfg_o,
    output gdl_cfg_t     [           1:0] gdl_cfg_o,
    output tcs_cfg_t     [           1:0] tcs_cfg_o,
    output tbl_req_t                      cal_tbl_req_o,
    input  tbl_rsp_t                      cal_tbl_rsp_i,
    output tbl_req_t                      gdl_tbl_req_o,
    input  tbl_rsp_t                      gdl_tbl_rsp_i,
    output tbl_req_t                      bdt_tbl_req_o,
    input  tbl_rsp_t                      bdt_tbl_rsp_i,
    output spy_ctrl_t                     spy_ctrl_o,
    input  spy_status_t                   spy_status_i,
    output spy_req_t                      spy_req_o,
    input  tbl_rsp_t                      spy_rsp_i,
    output logic                          copy_o,
    input  logic                          cal_copy_done_i,
    input  logic                          gdl_copy_done_i,
    input  logic                          bdt_copy_done_i,
    input  logic                          tables_ready_i,
    output logic                          rate_req_o,
    output logic         [ RateWordW-1:0] rate_word_o,
    input  tbl_rsp_t                      rate_rsp_i,
    input  logic                          rate_ready_i,
    output ctrl_t                         ctrl_o,
    output logic                          err_cnt_clear_o,
    output logic         [  NumLanes-1:0] lane_en_o,
    output logic         [  NumLanes-1:0] lane_err_clr_o,
    input  lane_status_t [  NumLanes-1:0] lane_status_i,
    input  logic                          lnk_ready_i,
    input  tcs_status_t                   tcs_status_i,
    input  logic                          derand_busy_i,
    input  logic         [           3:0] records_i
);

  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // address decode of the pages past the global registers, which eul_csr_regs decodes
  logic [3:0] page;
  logic [9:0] gword;
  logic [10:0] tbl_word;
  bank_word_t bank_word;
  logic in_bank;

  assign page = paddr_i[15:12];
  assign gword = paddr_i[11:2];
  assign tbl_word = paddr_i[12:2];
  assign bank_word = bank_word_t'(paddr_i[BankWordW+1:2]);
  assign in_bank = 32'(gword) < NumBankWords && BankMapped[bank_word];

  logic is_shadow;
  logic is_active;
  logic is_cal_tbl;
  logic is_gdl_tbl;
  logic is_bdt_tbl;
  logic is_table;
  logic is_rate;
  logic is_spy_part;
  logic is_spy_window;
  logic reg_mapped;
  logic reg_writable;
  logic reg_refused;
  logic swap_pend;
  logic swap_write;
  logic spy_busy;
  logic access_err;

  always_comb begin
    is_shadow = page == PageShadow && in_bank;
    is_active = page == PageActive && in_bank;
    is_cal_tbl = paddr_i[15:13] == CalTblBase[15:13] &&
        ((32'(tbl_word) - CalMaskWord0 < CalMaskWords) ||
         (32'(tbl_word) - CalPuWord0 < CalPuWords));
    is_gdl_tbl = paddr_i[15:13] == GdlTblBase[15:13] &&
        ((32'(tbl_word) - GdlCondWord0 < GdlCondWords) ||
         (32'(tbl_word) - GdlAlgoWord0 < GdlAlgoWords));
    is_bdt_tbl = paddr_i[15:13] == GdlTblBase[15:13] &&
        ((32'(tbl_word) - BdtNodeWord0 < BdtNodeWords) ||
         (32'(tbl_word) - BdtLeafWord0 < BdtLeafWords));
    is_table = is_cal_tbl || is_gdl_tbl || is_bdt_tbl;
    is_rate = page == PageRate && 32'(gword) < NumRateWords;
    is_spy_part = page == PageSpy && 32'(gword) - SpyPartWord0 < SpyPartWords;
    is_spy_window = is_spy_part || (page == PageSpy && 32'(gword) - SpyRowWord0 < SpyRowWords);

    access_err = !(reg_mapped || is_shadow || is_active || is_table || is_rate || is_spy_window) ||
        (pwrite_i && !(reg_writable || is_shadow || is_table || is_spy_window)) || reg_refused ||
        (is_shadow && pwrite_i && swap_pend) || (is_table && swap_pend) ||
        ((is_table || is_spy_window) && pwrite_i && pstrb_i != '1) || (is_spy_window && spy_busy);
  end

  // apb response
  logic start_access;
  logic complete;
  logic reg_access_q;
  logic reg_write;
  logic [31:0] wmask;
  logic [31:0] reg_rdata;
  logic [31:0] bank_rdata;
  logic [31:0] rdata;
  logic to_regs;
  logic start_table;
  logic [NumReqTargets-1:0] to_req;
  logic [NumReqTargets-1:0] req_q;
  logic [NumReqTargets-1:0] ack;
  logic [NumReqTargets-1:0][31:0] rsp_rdata;
  logic answer;
  logic [31:0] answer_rdata;

  assign start_access = psel_i && !pready_o && !(|req_q);
  assign complete = pready_o && psel_i && penable_i;
  assign reg_write = complete && reg_access_q && pwrite_i && !pslverr_o;

  // An access goes out as a request in its setup cycle, or the registers answer it. A rate
  // read goes out at once, because the counters return the count as of that cycle and wait
  // for the clear after reset themselves. Table and spy window accesses are held back until
  // the clears after reset are over, so that a clear cannot overwrite them.
  assign start_table = start_access && !access_err && tables_ready_i;

  always_comb begin
    to_req = '0;
    to_req[ReqCalTbl] = start_table && is_cal_tbl;
    to_req[ReqGdlTbl] = start_table && is_gdl_tbl;
    to_req[ReqBdtTbl] = start_table && is_bdt_tbl;
    to_req[ReqRate] = start_access && is_rate && !access_err;
    to_req[ReqSpy] = start_access && is_spy_window && !access_err && !spy_status_i.clearing;
  end

  assign to_regs = start_access && (access_err || !(is_table || is_rate || is_spy_window));

  // the request path, shared by the targets: the request is held until its target
  // acknowledges it, and the acknowledge answers the access
  logic req_we_q;
  logic req_bank_q;
  logic req_part_q;
  logic [TblAddrW-1:0] req_addr_q;
  logic [31:0] req_wdata_q;

  always_comb begin
    ack[ReqCalTbl] = cal_tbl_rsp_i.ack;
    ack[ReqGdlTbl] = gdl_tbl_rsp_i.ack;
    ack[ReqBdtTbl] = bdt_tbl_rsp_i.ack;
    ack[ReqRate] = rate_rsp_i.ack;
    ack[ReqSpy] = spy_rsp_i.ack;
    rsp_rdata[ReqCalTbl] = cal_tbl_rsp_i.rdata;
    rsp_rdata[ReqGdlTbl] = gdl_tbl_rsp_i.rdata;
    rsp_rdata[ReqBdtTbl] = bdt_tbl_rsp_i.rdata;
    rsp_rdata[ReqRate] = rate_rsp_i.rdata;
    rsp_rdata[ReqSpy] = spy_rsp_i.rdata;
  end

  assign answer = |(req_q & ack);

  always_comb begin
    for (int b = 0; b < ApbDataW / 8; b++) begin
      wmask[8*b+:8] = {8{pstrb_i[b]}};
    end
    rdata = reg_rdata | ({32{is_shadow || is_active}} & bank_rdata);
    answer_rdata = '0;
    for (int t = 0; t < NumReqTargets; t++) begin
      answer_rdata |= {32{req_q[t] && !req_we_q}} & rsp_rdata[t];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= '0;
      req_we_q    <= 1'b0;
      req_bank_q  <= 1'b0;
      req_part_q  <= 1'b0;
      req_addr_q  <= '0;
      req_wdata_q <= '0;
    end else if (|to_req) begin
      req_q       <= to_req;
      req_we_q    <= pwrite_i;
      req_bank_q  <= !tcs_status_i.active_bank;
      req_part_q  <= is_spy_part;
      req_addr_q  <= is_spy_part ? TblAddrW'(gword - 10'(SpyPartWord0)) : tbl_word;
      req_wdata_q <= pwdata_i;
    end else if (answer) begin
      req_q <= '0;
    end
  end

  always_comb begin
    cal_tbl_req_o = '{
        req: req_q[ReqCalTbl],
        bank: req_bank_q,
        we: req_we_q,
        addr: req_addr_q,
        wdata: req_wdata_q
    };
    gdl_tbl_req_o = cal_tbl_req_o;
    gdl_tbl_req_o.req = req_q[ReqGdlTbl];
    bdt_tbl_req_o = cal_tbl_req_o;
    bdt_tbl_req_o.req = req_q[ReqBdtTbl];
    rate_req_o = req_q[ReqRate];
    rate_word_o = req_addr_q[RateWordW-1:0];
    spy_req_o = '{
        req: req_q[ReqSpy],
        we: req_we_q,
        part: req_part_q,
        word: req_addr_q[SpyWordW-1:0],
        wdata: req_wdata_q
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_o     <= 1'b0;
      pslverr_o    <= 1'b0;
      prdata_o     <= '0;
      reg_access_q <= 1'b0;
    end else begin
      pready_o <= to_regs || answer;
      if (|to_req) begin
        reg_access_q <= 1'b0;
      end
      if (to_regs) begin
        reg_access_q <= 1'b1;
        pslverr_o    <= access_err;
        prdata_o     <= (access_err || pwrite_i) ? '0 : rdata;
      end
      if (answer) begin
        pslverr_o <= 1'b0;
        prdata_o  <= answer_rdata;
      end
    end
  end

  eul_csr_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .paddr_i        (paddr_i[ApbAddrW-1:2]),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .wmask_i        (wmask),
      .write_i        (reg_write),
      .mapped_o       (reg_mapped),
      .writable_o     (reg_writable),
      .refused_o      (reg_refused),
      .rdata_o        (reg_rdata),
      .swap_pend_i    (swap_pend),
      .swap_write_o   (swap_write),
      .tables_ready_i (tables_ready_i),
      .rate_ready_i   (rate_ready_i),
      .lnk_ready_i    (lnk_ready_i),
      .derand_busy_i  (derand_busy_i),
      .records_i      (records_i),
      .tcs_status_i   (tcs_status_i),
      .lane_status_i  (lane_status_i),
      .spy_status_i   (spy_status_i),
      .spy_busy_o     (spy_busy),
      .spy_ctrl_o     (spy_ctrl_o),
      .ctrl_o         (ctrl_o),
      .err_cnt_clear_o(err_cnt_clear_o),
      .lane_en_o      (lane_en_o),
      .lane_err_clr_o (lane_err_clr_o)
  );

  // swap, copied once the old bank has drained after the marker crossing
  localparam int unsigned DrainCycles = L1aLatency - 1;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  swap_state_e swap_state_q;
  logic shadow_bank;

  assign swap_pend   = swap_state_q != SwapIdle;
  assign shadow_bank = !tcs_status_i.active_bank;

  logic [DrainW-1:0] drain_q;
  // copies done: cal, gdl, bdt
  logic [2:0] done_q;
  logic [2:0] done;
  logic copy_now;

  assign done = done_q | {cal_copy_done_i, gdl_copy_done_i, bdt_copy_done_i};
  assign copy_now = swap_state_q == SwapDrain && drain_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_state_q <= SwapIdle;
      drain_q      <= '0;
      done_q       <= '0;
      copy_o       <= 1'b0;
    end else begin
      copy_o <= copy_now;
      unique case (swap_state_q)
        SwapIdle: begin
          if (swap_write) begin
            swap_state_q <= SwapApply;
          end
        end
        SwapApply: begin
          if (tcs_status_i.swap_applied) begin
            swap_state_q <= SwapDrain;
            drain_q      <= DrainW'(DrainCycles);
          end
        end
        SwapDrain: begin
          drain_q <= drain_q - DrainW'(1);
          if (copy_now) begin
            swap_state_q <= SwapCopy;
            done_q       <= '0;
          end
        end
        SwapCopy: begin
          done_q <= done;
          if (&done) begin
            swap_state_q <= SwapIdle;
          end
        end
        default: swap_state_q <= SwapIdle;
      endcase
    end
  end

  // register banks: the shadow bank takes the writes and, at the copy, the new active bank
  bank_words_t [1:0] bank_words;
  logic [1:0][31:0] banks_rdata;

  assign bank_rdata = banks_rdata[is_shadow?shadow_bank : tcs_status_i.active_bank];

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    eul_csr_bank u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .we_i        (reg_write && is_shadow && shadow_bank == 1'(b)),
        .word_i      (bank_word),
        .wdata_i     (pwdata_i),
        .wmask_i     (wmask),
        .copy_i      (copy_now && shadow_bank == 1'(b)),
        .copy_words_i(bank_words[1-b]),
        .words_o     (bank_words[b]),
        .rdata_o     (banks_rdata[b]),
        .cal_cfg_o   (cal_cfg_o[b]),
        .egc_cfg_o   (egc_cfg_o[b]),
        .jet_cfg_o   (jet_cfg_o[b]),
        .sum_cfg_o   (sum_cfg_o[b]),
        .trk_cfg_o   (trk_cfg_o[b]),
        .muo_cfg_o   (muo_cfg_o[b]),
        .tau_cfg_o   (tau_cfg_o[b]),
        .gdl_cfg_o   (gdl_cfg_o[b]),
        .tcs_cfg_o   (tcs_cfg_o[b])
    );
  end

  // apb protocol
  `EUL_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `EUL_ASSERT(ApbSetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `EUL_ASSERT(ApbEnableAfterSetup, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `EUL_ASSERT(ApbStableWhileWaiting,
              psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `EUL_ASSERT(ReadyOneCycle, pready_o |=> !pready_o)
  `EUL_ASSERT(ErrorReadsZero, pslverr_o && pready_o |-> prdata_o == '0)

  // requests
  `EUL_ASSERT(OneReq, $onehot0(req_q))
  `EUL_ASSERT(ReqHeld, |(req_q & ~ack) |=> $stable({req_q, req_we_q, req_bank_q, req_part_q,
                                                    req_addr_q, req_wdata_q}))
  `EUL_ASSERT(NoTableReqWhilePending,
              req_q[ReqCalTbl] || req_q[ReqGdlTbl] || req_q[ReqBdtTbl] |-> !swap_pend)
  `EUL_ASSERT(CopyAfterApply, copy_o |-> swap_state_q == SwapCopy)
  `EUL_ASSERT(CopyLeavesBanksEqual, swap_state_q == SwapCopy |-> bank_words[0] == bank_words[1])
  `EUL_ASSERT(BdtReqInWindow, bdt_tbl_req_o.req |-> bdt_tbl_req_o.addr[10:8] inside {3'h5, 3'h6})
  `EUL_ASSERT(RateReqAtSetup, $rose(rate_req_o) |-> $past(psel_i && !penable_i))
  `EUL_ASSERT(SpyReqNotBusy, $rose(spy_req_o.req) |-> !$past(spy_busy))
  `EUL_ASSERT(SpyReqNotClearing, spy_req_o.req |-> !spy_status_i.clearing)
`ifndef SYNTHESIS
  // a swap as seen at the pins: pending from an accepted SWAP write until every
  // table copy reports done
  localparam int unsigned AgeW = 8;
  localparam logic [AgeW-1:0] CopyEarliest = AgeW'(L1aLatency - CyclesPerXing - 1);
  localparam logic [AgeW-1:0] ClearLatest = AgeW'(L1aLatency + 50 - 1);

  logic pin_complete;
  logic pin_pend_q;
  logic pin_applied_q;
  logic [AgeW-1:0] pin_age_q;
  logic copying_q;
  // copies seen done: cal, gdl, bdt
  logic [2:0] seen_q;
  logic [2:0] seen;
  logic setup_err_q;
  logic setup_status_q;
  logic setup_pend_q;

  assign pin_complete = psel_i && penable_i && pready_o;
  assign seen = seen_q | ({3{copying_q || copy_o}} &
                          {cal_copy_done_i, gdl_copy_done_i, bdt_copy_done_i});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_pend_q <= 1'b0;
      pin_applied_q <= 1'b0;
      pin_age_q <= '0;
      copying_q <= 1'b0;
      seen_q <= '0;
      setup_err_q <= 1'b0;
      setup_status_q <= 1'b0;
      setup_pend_q <= 1'b0;
    end else begin
      if (pin_complete && pwrite_i && paddr_i[15:2] == 14'(AddrCtrl >> 2) && pstrb_i[0] &&
          pwdata_i[0] && !pslverr_o && !pin_pend_q) begin
        pin_pend_q <= 1'b1;
        pin_applied_q <= 1'b0;
      end else if (&seen) begin
        pin_pend_q <= 1'b0;
      end
      if (tcs_status_i.swap_applied) begin
        pin_applied_q <= 1'b1;
        pin_age_q <= AgeW'(1);
      end else if (pin_age_q != '1) begin
        pin_age_q <= pin_age_q + 1'b1;
      end
      copying_q <= (copying_q || copy_o) && !(&seen);
      seen_q <= (&seen) ? '0 : seen;
      if (psel_i && !penable_i) begin
        setup_err_q <= pin_pend_q && ((paddr_i[15:12] == PageShadow && pwrite_i) ||
                                      paddr_i[15:14] == 2'b01);
        setup_status_q <= !pwrite_i && paddr_i == ApbAddrW'(AddrStatus);
        setup_pend_q <= pin_pend_q;
      end
    end
  end
`endif

  // shadow writes and table accesses fail over the whole pending window,
  // which STATUS shows, and the copy waits for the last crossing of the old bank
  `EUL_ASSERT(ErrorWhilePending, pin_complete && setup_err_q |-> pslverr_o)
  `EUL_ASSERT(StatusShowsPending,
              pin_complete && setup_status_q && !pslverr_o |-> prdata_o[1] == setup_pend_q)
  `EUL_ASSERT(CopyAfterOldBank, copy_o |-> pin_pend_q && pin_applied_q && pin_age_q >= CopyEarliest)
  `EUL_ASSERT(SwapClearsInTime, pin_pend_q && pin_applied_q |-> pin_age_q < ClearLatest)

endmodule
