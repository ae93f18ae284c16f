`include "eul_assert.svh"

module csr_swap
  import eul_pkg::*;
  import eul_csr_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          strobe_i,
    input logic                          orbit_i,
    input logic                          resync_i,
    input logic                          daq_busy_i,
    input logic                          derand_busy_i,
    input logic                          lnk_ready_i,
    input logic                          tables_ready_i,
    input algo_res_t                     algo_i,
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
    input logic                          cal_copy_done_i,
    input logic                          gdl_copy_done_i,
    input logic                          bdt_copy_done_i,
    input lane_status_t [  NumLanes-1:0] lane_status_i,
    input logic         [           3:0] records_i
);

  localparam int unsigned PhaseW = $clog2(CyclesPerXing);
  localparam int unsigned AgeW = 8;
  // the tables copy within one crossing of the copy pulse
  localparam int unsigned CopyCycles = CyclesPerXing;
  localparam logic [AgeW-1:0] CopyEarliest = AgeW'(L1aLatency - CyclesPerXing);
  localparam logic [AgeW-1:0] ClearLatest = AgeW'(L1aLatency + 50);

  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // apb requester and table copies
  logic psel_q;
  logic penable_q;
  logic pready_q;
  logic pwrite_q;
  logic [ApbAddrW-1:0] paddr_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [ApbDataW/8-1:0] pstrb_q;
  logic cal_copying_q;
  logic gdl_copying_q;
  logic bdt_copying_q;
  logic [AgeW-1:0] copy_age_q;

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  cal_cfg_t [1:0] cal_cfg;
  egc_cfg_t [1:0] egc_cfg;
  jet_cfg_t [1:0] jet_cfg;
  sum_cfg_t [1:0] sum_cfg;
  trk_cfg_t [1:0] trk_cfg;
  muo_cfg_t [1:0] muo_cfg;
  tau_cfg_t [1:0] tau_cfg;
  gdl_cfg_t [1:0] gdl_cfg;
  tcs_cfg_t [1:0] tcs_cfg;
  tbl_req_t cal_tbl_req;
  tbl_req_t gdl_tbl_req;
  tbl_req_t bdt_tbl_req;
  logic copy;
  ctrl_t ctrl;
  logic [NumLanes-1:0] lane_en;
  logic [NumLanes-1:0] lane_err_clr;
  tcs_status_t tcs_status;
  xing_t xing;
  decision_t decision;
  logic l1a_valid;
  logic l1a_accept;
  xnum_t l1a_xnum;
  logic [NumAlgos-1:0] l1a_algo;

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      if (penable_i) begin
        assume (psel_i && $past(rst_ni) && psel_q && (!penable_q || !pready_q));
      end
      if ($past(rst_ni) && psel_q && (!penable_q || !pready_q)) begin
        assume (psel_i && penable_i && pwrite_i == pwrite_q && paddr_i == paddr_q &&
                pwdata_i == pwdata_q && pstrb_i == pstrb_q);
      end
      if (cal_copy_done_i) begin
        assume (cal_copying_q);
      end
      if (gdl_copy_done_i) begin
        assume (gdl_copying_q);
      end
      if (bdt_copy_done_i) begin
        assume (bdt_copying_q);
      end
      if (cal_copying_q || gdl_copying_q || bdt_copying_q) begin
        assume (copy_age_q < AgeW'(CopyCycles));
      end
    end
  end

  logic rate_req;
  logic [eul_csr_pkg::RateWordW-1:0] rate_word;
  tbl_rsp_t rate_rsp;
  logic rate_ready;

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
      .cal_cfg_o      (cal_cfg),
      .egc_cfg_o      (egc_cfg),
      .jet_cfg_o      (jet_cfg),
      .sum_cfg_o      (sum_cfg),
      .trk_cfg_o      (trk_cfg),
      .muo_cfg_o      (muo_cfg),
      .tau_cfg_o      (tau_cfg),
      .gdl_cfg_o      (gdl_cfg),
      .tcs_cfg_o      (tcs_cfg),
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
      .lane_en_o      (lane_en),
      .lane_err_clr_o (lane_err_clr),
      .lane_status_i  (lane_status_i),
      .lnk_ready_i    (lnk_ready_i),
      .tcs_status_i   (tcs_status),
      .derand_busy_i  (derand_busy_i),
      .records_i      (records_i),
      .rate_req_o     (rate_req),
      .rate_word_o    (rate_word),
      .rate_rsp_i     (rate_rsp),
      .rate_ready_i   (rate_ready),
      .err_cnt_clear_o()
  );

  eul_tcs u_tcs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strobe_i      (strobe_i),
      .orbit_i       (orbit_i),
      .resync_i      (resync_i),
      .daq_busy_i    (daq_busy_i),
      .derand_busy_i (derand_busy_i),
      .lnk_ready_i   (lnk_ready_i),
      .tables_ready_i(tables_ready_i),
      .swap_req_i    (ctrl.swap_req),
      .cnt_clear_i   (ctrl.cnt_clear),
      .cfg_i         ('0),
      .algo_i        (algo_i),
      .xing_o        (xing),
      .decision_o    (decision),
      .l1a_valid_o   (l1a_valid),
      .l1a_accept_o  (l1a_accept),
      .l1a_xnum_o    (l1a_xnum),
      .l1a_algo_o    (l1a_algo),
      .status_o      (tcs_status),
      .rate_req_i    (rate_req),
      .rate_word_i   (rate_word),
      .rate_rsp_o    (rate_rsp),
      .rate_ready_o  (rate_ready)
  );

  // crossings and markers as the specification takes them from the pins
  logic started_q;
  logic [PhaseW-1:0] phase_q;
  logic orbit_prev_q;
  logic marker_pend_q;
  logic start;
  logic marker;

  assign start  = started_q ? (phase_q == '0) : strobe_i;
  assign marker = start && ((orbit_i && !orbit_prev_q) || marker_pend_q);

  // a swap: pending from an accepted SWAP write until every copy is done,
  // due at the first marker crossing two or more cycles after the write
  logic complete;
  logic swap_write;
  logic protected_access;
  logic pend_q;
  logic written_q;
  logic armed_q;
  logic bank_q;
  logic swap_now;
  logic marker_q;
  logic start_q;
  logic applied_q;
  logic [AgeW-1:0] age_q;
  logic copy_done;
  logic setup_err_q;
  logic setup_status_q;
  logic setup_pend_q;

  assign complete = psel_i && penable_i && pready;
  assign swap_write = complete && pwrite_i && paddr_i[15:2] == 14'(AddrCtrl >> 2) && pstrb_i[0] &&
      pwdata_i[0] && !pslverr && !pend_q;
  assign protected_access = (paddr_i[15:12] == PageShadow && pwrite_i) || paddr_i[15:14] == 2'b01;
  assign swap_now = marker && armed_q;
  assign copy_done = (cal_copying_q || gdl_copying_q || bdt_copying_q) &&
      !((cal_copying_q && !cal_copy_done_i) || (gdl_copying_q && !gdl_copy_done_i) ||
        (bdt_copying_q && !bdt_copy_done_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      phase_q <= '0;
      orbit_prev_q <= 1'b0;
      marker_pend_q <= 1'b0;
      psel_q <= 1'b0;
      penable_q <= 1'b0;
      pready_q <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q <= '0;
      pwdata_q <= '0;
      pstrb_q <= '0;
      cal_copying_q <= 1'b0;
      gdl_copying_q <= 1'b0;
      bdt_copying_q <= 1'b0;
      copy_age_q <= '0;
      pend_q <= 1'b0;
      written_q <= 1'b0;
      armed_q <= 1'b0;
      bank_q <= 1'b0;
      marker_q <= 1'b0;
      start_q <= 1'b0;
      applied_q <= 1'b0;
      age_q <= '0;
      setup_err_q <= 1'b0;
      setup_status_q <= 1'b0;
      setup_pend_q <= 1'b0;
    end else begin
      if (start) begin
        started_q <= 1'b1;
        phase_q   <= PhaseW'(1);
      end else if (started_q) begin
        phase_q <= (phase_q == PhaseW'(CyclesPerXing - 1)) ? '0 : phase_q + 1'b1;
      end
      orbit_prev_q <= orbit_i;
      marker_pend_q <= !start && (marker_pend_q || (orbit_i && !orbit_prev_q));
      psel_q <= psel_i;
      penable_q <= penable_i;
      pready_q <= pready;
      pwrite_q <= pwrite_i;
      paddr_q <= paddr_i;
      pwdata_q <= pwdata_i;
      pstrb_q <= pstrb_i;

      if (copy) begin
        cal_copying_q <= 1'b1;
        gdl_copying_q <= 1'b1;
        bdt_copying_q <= 1'b1;
        copy_age_q <= '0;
      end else begin
        cal_copying_q <= cal_copying_q && !cal_copy_done_i;
        gdl_copying_q <= gdl_copying_q && !gdl_copy_done_i;
        bdt_copying_q <= bdt_copying_q && !bdt_copy_done_i;
        copy_age_q <= copy_age_q + AgeW'(copy_age_q != '1);
      end

      if (swap_write) begin
        pend_q <= 1'b1;
      end else if (copy_done) begin
        pend_q <= 1'b0;
      end
      written_q <= swap_write;
      armed_q <= (armed_q && !swap_now) || written_q;
      bank_q <= bank_q ^ swap_now;
      marker_q <= marker;
      start_q <= start;
      if (swap_write) begin
        applied_q <= 1'b0;
      end else if (swap_now) begin
        applied_q <= 1'b1;
      end
      if (swap_now) begin
        age_q <= AgeW'(1);
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end

      if (psel_i && !penable_i) begin
        setup_err_q <= pend_q && protected_access;
        setup_status_q <= !pwrite_i && paddr_i[15:2] == 14'(AddrStatus >> 2);
        setup_pend_q <= pend_q;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!init_q && rst_ni && $past(rst_ni)) begin
      // every crossing carries the bank of the swaps applied at marker crossings
      assert (xing.start == start_q);
      if (start_q) begin
        assert (xing.tag.first == marker_q);
        assert (xing.tag.bank == bank_q);
      end

      // shadow writes and table accesses fail over the whole pending window
      if (complete && setup_err_q) begin
        assert (pslverr);
      end
      if (complete && setup_status_q && !pslverr) begin
        assert (prdata[1] == setup_pend_q);
      end

      // the copy waits for the last decision of the old bank, and the swap
      // ends within L + 50 cycles of its marker
      if (copy) begin
        assert (pend_q && applied_q && age_q >= CopyEarliest);
      end
      if (pend_q && applied_q) begin
        assert (age_q < ClearLatest);
      end

      // the unit state behind the swap against the reference
      assert (u_tcs.started_q == started_q);
      assert (!started_q || u_tcs.phase_q == phase_q);
      assert (u_tcs.orbit_prev_q == orbit_prev_q);
      assert (u_tcs.marker_pend_q == marker_pend_q);
      assert (u_tcs.bank_q == bank_q);
      assert (u_tcs.swap_pend_q == armed_q);
      assert (ctrl.swap_req == written_q);
      assert ((u_csr.swap_state_q != '0) == pend_q);
      assert (!(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req) ||
              (!pend_q && psel_q && !pready_q));
      assert (!(cal_tbl_req.req && gdl_tbl_req.req) && !(cal_tbl_req.req && bdt_tbl_req.req) &&
              !(gdl_tbl_req.req && bdt_tbl_req.req));
      assert (!rate_req || (psel_q && !pready_q && paddr_q[15:12] == PageRate));
      assert (!rate_req || !(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req));
      assert (rate_req || u_tcs.u_rate.rd_state_q == '0);
      assert (!(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req) ||
              (paddr_q[15:14] == 2'b01 && !u_csr.reg_access_q));
      assert (!bdt_tbl_req.req || (paddr_q[15:13] == 3'b011 && paddr_q[12:10] >= 3'b101 &&
                                   paddr_q[12:10] <= 3'b110));
      assert (!pready || u_csr.reg_access_q || paddr_q[15:14] == 2'b01 ||
              paddr_q[15:12] == PageRate || paddr_q[15:12] == PageSpy);
      assert (!spy_req.req || (paddr_q[15:12] == PageSpy && !u_csr.reg_access_q && psel_q &&
                               !pready_q));
      assert (!spy_req.req || !(cal_tbl_req.req || gdl_tbl_req.req || bdt_tbl_req.req || rate_req));
      if (psel_i && penable_i) begin
        assert (setup_status_q == (!pwrite_i && paddr_i[15:2] == 14'(AddrStatus >> 2)));
        assert (!setup_err_q || pready);
      end
      assert (!pready || (psel_q && (!penable_q || !pready_q)));
      assert (!(armed_q || written_q) || (pend_q && !applied_q));
      assert (u_tcs.swap_applied_q == (pend_q && applied_q && age_q == AgeW'(1)));
      case (u_csr.swap_state_q)
        2'd1: assert (!applied_q || age_q == AgeW'(1));
        2'd2: assert (applied_q && 32'(u_csr.drain_q) == L1aLatency + 1 - 32'(age_q));
        2'd3: assert (applied_q && (cal_copying_q || gdl_copying_q || bdt_copying_q || copy));
        default: ;
      endcase
      assert (copy == (u_csr.swap_state_q == 2'd3 && !cal_copying_q && !gdl_copying_q &&
                       !bdt_copying_q));
      assert (!(cal_copying_q || gdl_copying_q || bdt_copying_q) || u_csr.swap_state_q == 2'd3);
      if (u_csr.swap_state_q == 2'd3 && !copy) begin
        assert (u_csr.done_q == ~{cal_copying_q, gdl_copying_q, bdt_copying_q});
        assert (32'(age_q) == L1aLatency + 3 + 32'(copy_age_q));
      end
      if (copy) begin
        assert (32'(age_q) == L1aLatency + 2);
      end
    end
  end

endmodule
