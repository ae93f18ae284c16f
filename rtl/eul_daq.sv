`include "eul_assert.svh"

module eul_daq
  import eul_pkg::*;
#(
    parameter int unsigned Records = NumRecords,
    parameter int unsigned Beats   = RecordBeats,
    parameter int unsigned BusyAt  = BusyRecords,
    parameter int unsigned Slots   = NumSlots
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  tvec_t                    tvec_i,
    input  lane_err_t                lane_err_i,
    input  decision_t                decision_i,
    output logic                     busy_o,
    output logic      [         3:0] records_o,
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic      [AxiDataW-1:0] m_axis_tdata_o,
    output logic                     m_axis_tlast_o
);

  // record geometry
  localparam int unsigned BeatsPerWord = 4;
  localparam int unsigned WordW = BeatsPerWord * AxiDataW;
  localparam int unsigned ImageWords = (RecordBeats + BeatsPerWord - 1) / BeatsPerWord;
  localparam int unsigned RecordWords = (Beats + BeatsPerWord - 1) / BeatsPerWord;
  localparam int unsigned WordIdxW = $clog2(RecordWords);
  localparam int unsigned SlotW = $clog2(Slots);
  // slots sit a power of two words apart so that the address is {slot, word},
  // which leaves the top four slots unused
  localparam int unsigned RamAddrW = SlotW + WordIdxW;
  localparam int unsigned RamDepth = 1 << RamAddrW;
  localparam int unsigned ErrHiW = NumLanes - NumCalLanes;
  localparam int unsigned RecCntW = $clog2(Records + 1);
  localparam int unsigned RecPtrW = $clog2(Records);
  localparam logic [WordIdxW-1:0] LastWord = WordIdxW'(RecordWords - 1);
  localparam int unsigned BeatIdxW = $clog2(BeatsPerWord);
  localparam logic [BeatIdxW-1:0] LastBeat = BeatIdxW'(BeatsPerWord - 1);
  // the last word of a record may be partly used, and its other beats are never sent
  localparam logic [BeatIdxW-1:0] EndBeat = BeatIdxW'((Beats - 1) % BeatsPerWord);
  localparam int unsigned SumsWord = 5;
  localparam int unsigned ScoreBeat = RecordBeats - 1;

  // lane errors wait from TLaneErr to TVector, and the decision comes
  // L1aLatency - TVector cycles after the vector
  localparam int unsigned ErrDepth = (TVector - TLaneErr) / CyclesPerXing + 2;
  localparam int unsigned ErrPtrW = $clog2(ErrDepth);
  localparam int unsigned PendDepth = (L1aLatency - TVector) / CyclesPerXing + 2;
  localparam int unsigned PendPtrW = $clog2(PendDepth);

  // record pointers wrap by overflow, and every record held and every crossing
  // awaiting its decision may own a slot
  if (Beats > RecordBeats || RecordWords < 2) begin : gen_bad_beats
    $error("eul_daq: Beats must fill two words and stay within RecordBeats");
  end
  if (RecordWords < ImageWords && Beats % BeatsPerWord != 0) begin : gen_bad_short
    $error("eul_daq: a shortened record must end with the whole sums word");
  end
  if (Records < 2 || Records > 8 || (Records & (Records - 1)) != 0) begin : gen_bad_records
    $error("eul_daq: Records must be a power of two from 2 to 8");
  end
  if (BusyAt < 1 || BusyAt > Records) begin : gen_bad_busy
    $error("eul_daq: BusyAt outside 1 to Records");
  end
  if (Slots < Records + PendDepth) begin : gen_bad_slots
    $error("eul_daq: fewer slots than records and pending crossings");
  end

  // five words let a read start in each of the three RAM cycles a crossing
  // leaves free, with two reads in flight and the word being sent short of
  // its last beat, while records wait
  // a word on its last beat frees its entry at the edge that starts a read,
  // so the room count leaves it out
  localparam int unsigned BufWords = 5;
  localparam int unsigned BufIdxW = $clog2(BufWords);
  localparam int unsigned BufCntW = $clog2(BufWords + 1);
  localparam int unsigned FillW = $clog2(BufWords + 3);
  localparam logic [BufIdxW-1:0] LastBuf = BufIdxW'(BufWords - 1);

  typedef struct packed {
    xnum_t xnum;
    logic [NumLanes-1:0] err;
  } err_entry_t;

  typedef struct packed {
    logic has_slot;
    logic [SlotW-1:0] slot;
    xnum_t xnum;
    logic [31:0] sum_bits;
    vtx_t vtx;
    logic [ErrHiW-1:0] err_hi;
  } pend_entry_t;

  typedef struct packed {
    logic [31:0] event_num;
    logic [19:0] orbit;
    xnum_t xnum;
    logic [NumAlgos-1:0] pre;
    logic [NumAlgos-1:0] post;
    logic [31:0] sum_bits;
    logic bank;
    logic first;
    vtx_t vtx;
    logic [ErrHiW-1:0] err_hi;
    logic [SlotW-1:0] slot;
  } header_t;

  typedef logic [BeatsPerWord-1:0][AxiDataW-1:0] word_t;

  function automatic logic [31:0] eg_word(eg_obj_t eg);
    eg_word = '0;
    if (eg.cand.valid) begin
      eg_word = {1'b1, eg.cat, eg.cand.eta, eg.cand.phi, eg.trk_iso, 5'b0, eg.cand.et};
    end
  endfunction

  function automatic logic [31:0] jet_word(jet_t jet);
    jet_word = '0;
    if (jet.valid) begin
      jet_word = {1'b1, 2'b0, jet.eta, jet.phi, 4'b0, jet.et};
    end
  endfunction

  // verilator lint_off UNUSEDSIGNAL  // the pT code is not carried in the record
  function automatic logic [31:0] mu_word(muon_t mu);
    mu_word = '0;
    if (mu.valid) begin
      mu_word = {1'b1, mu.iso, mu.charge, mu.quality, mu.eta, mu.phi, 1'b0, mu.pt};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [31:0] tau_word(tau_t tau);
    tau_word = '0;
    if (tau.valid) begin
      tau_word = {1'b1, tau.iso, 1'b0, tau.eta, tau.phi, 6'b0, tau.et};
    end
  endfunction

  // lane error queue
  err_entry_t [ErrDepth-1:0] err_q;
  logic [ErrPtrW-1:0] err_wr_q;
  logic [ErrPtrW-1:0] err_rd_q;
  logic [ErrPtrW:0] err_cnt_q;
  err_entry_t err_head;
  logic err_push;
  logic err_pop;

  // slots and crossings awaiting their decision
  logic [Slots-1:0] free_q;
  logic [SlotW-1:0] free_slot;
  logic free_any;
  pend_entry_t [PendDepth-1:0] pend_q;
  logic [PendPtrW-1:0] pend_wr_q;
  logic [PendPtrW-1:0] pend_rd_q;
  logic [PendPtrW:0] pend_cnt_q;
  pend_entry_t pend_head;
  pend_entry_t pend_new;
  logic vec_take;
  logic dec_take;
  logic dec_keep;
  logic dec_drop;

  // slot writes
  logic burst_q;
  logic [WordIdxW-1:0] burst_word_q;
  logic [SlotW-1:0] burst_slot_q;
  logic [AxiDataW-1:0] err_lo_q;
  logic hdr_valid_q;
  header_t hdr_q;
  word_t [ImageWords-1:0] body;
  word_t burst_data;
  word_t head_word;

  // record queue and reads
  logic [Records-1:0][SlotW-1:0] rec_q;
  logic [RecPtrW-1:0] rec_wr_q;
  logic [RecPtrW-1:0] rec_rd_q;
  logic [RecCntW-1:0] rec_cnt_q;
  logic [WordIdxW-1:0] rd_word_q;
  logic wr_body;
  logic wr_head;
  logic rd_go;
  logic rd_done;
  logic [FillW-1:0] inflight;

  // single port
  logic ram_ce_q;
  logic ram_we_q;
  logic [RamAddrW-1:0] ram_addr_q;
  logic ram_last_q;
  word_t ram_wdata_q;
  word_t ram_rdata;
  logic rd_valid_q;
  logic rd_last_q;

  // output buffer
  word_t [BufWords-1:0] buf_q;
  logic [BufWords-1:0] buf_last_q;
  logic [BufIdxW-1:0] buf_wr_q;
  logic [BufIdxW-1:0] buf_rd_q;
  logic [BufCntW-1:0] buf_cnt_q;
  logic [BeatIdxW-1:0] beat_q;
  logic out_load;
  logic out_end;
  logic buf_pop;
  logic tvalid_q;
  logic [AxiDataW-1:0] tdata_q;
  logic tlast_q;

  // held records
  logic [RecCntW-1:0] held_q;
  logic [RecCntW-1:0] held_d;
  logic busy_q;
  logic rec_done;

  // lane error queue

  assign err_push = lane_err_i.valid;
  assign err_pop  = tvec_i.valid && (err_cnt_q != '0);
  assign err_head = err_q[err_rd_q];

  always_ff @(posedge clk_i) begin
    if (err_push) begin
      err_q[err_wr_q] <= '{xnum: lane_err_i.tag.xnum, err: lane_err_i.err};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_wr_q  <= '0;
      err_rd_q  <= '0;
      err_cnt_q <= '0;
    end else begin
      if (err_push) begin
        err_wr_q <= (err_wr_q == ErrPtrW'(ErrDepth - 1)) ? '0 : err_wr_q + 1'b1;
      end
      if (err_pop) begin
        err_rd_q <= (err_rd_q == ErrPtrW'(ErrDepth - 1)) ? '0 : err_rd_q + 1'b1;
      end
      err_cnt_q <= err_cnt_q + (ErrPtrW + 1)'(err_push) - (ErrPtrW + 1)'(err_pop);
    end
  end

  // slot allocation

  always_comb begin
    free_slot = '0;
    free_any  = 1'b0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        free_slot = SlotW'(s);
        free_any  = 1'b1;
      end
    end
  end

  assign vec_take = tvec_i.valid;

  always_comb begin
    pend_new.has_slot = free_any;
    pend_new.slot = free_slot;
    pend_new.xnum = tvec_i.tag.xnum;
    pend_new.sum_bits = tvec_i.sums.bits;
    pend_new.vtx = tvec_i.vtx;
    pend_new.err_hi = (err_cnt_q != '0) ? err_head.err[NumLanes-1:NumCalLanes] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (vec_take) begin
      pend_q[pend_wr_q] <= pend_new;
    end
  end

  // decision

  assign pend_head = pend_q[pend_rd_q];
  assign dec_take = decision_i.valid && (pend_cnt_q != '0);
  assign dec_keep = dec_take && pend_head.has_slot && decision_i.accept
                  && (held_q < RecCntW'(Records));
  assign dec_drop = dec_take && pend_head.has_slot && !dec_keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_wr_q  <= '0;
      pend_rd_q  <= '0;
      pend_cnt_q <= '0;
    end else begin
      if (vec_take) begin
        pend_wr_q <= pend_wr_q + 1'b1;
      end
      if (dec_take) begin
        pend_rd_q <= pend_rd_q + 1'b1;
      end
      pend_cnt_q <= pend_cnt_q + (PendPtrW + 1)'(vec_take) - (PendPtrW + 1)'(dec_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_keep) begin
      hdr_q.event_num <= decision_i.event_num;
      hdr_q.orbit <= decision_i.orbit[19:0];
      hdr_q.xnum <= decision_i.tag.xnum;
      hdr_q.pre <= decision_i.pre;
      hdr_q.post <= decision_i.post;
      hdr_q.sum_bits <= pend_head.sum_bits;
      hdr_q.bank <= decision_i.tag.bank;
      hdr_q.first <= decision_i.tag.first;
      hdr_q.vtx <= pend_head.vtx;
      hdr_q.err_hi <= pend_head.err_hi;
      hdr_q.slot <= pend_head.slot;
    end
  end

  // record image

  always_comb begin
    body = '0;
    body[1][0] = err_lo_q;
    for (int b = 0; b < NumEgSorted / 2; b++) begin
      body[(5+b)/BeatsPerWord][(5+b)%BeatsPerWord] = {
        eg_word(tvec_i.eg[2*b+1]), eg_word(tvec_i.eg[2*b])
      };
    end
    for (int b = 0; b < NumJetSorted / 2; b++) begin
      body[(11+b)/BeatsPerWord][(11+b)%BeatsPerWord] = {
        jet_word(tvec_i.jet[2*b+1]), jet_word(tvec_i.jet[2*b])
      };
    end
    for (int b = 0; b < NumMuSorted / 2; b++) begin
      body[(17+b)/BeatsPerWord][(17+b)%BeatsPerWord] = {
        mu_word(tvec_i.mu[2*b+1]), mu_word(tvec_i.mu[2*b])
      };
    end
    body[SumsWord][1] = {32'(tvec_i.sums.ht), 32'(tvec_i.sums.et)};
    body[SumsWord][2] = {32'(signed'(tvec_i.sums.ey)), 32'(signed'(tvec_i.sums.ex))};
    body[SumsWord][3] = {tvec_i.sums.mht2, tvec_i.sums.met2};
    for (int b = 0; b < NumTauSorted / 2; b++) begin
      body[(24+b)/BeatsPerWord][(24+b)%BeatsPerWord] = {
        tau_word(tvec_i.tau[2*b+1]), tau_word(tvec_i.tau[2*b])
      };
    end
    body[ScoreBeat/BeatsPerWord][ScoreBeat%BeatsPerWord] = AxiDataW'(unsigned'(tvec_i.score));
  end

  always_comb begin
    head_word = '0;
    head_word[0] = {hdr_q.event_num, hdr_q.orbit, hdr_q.xnum};
    head_word[1] = hdr_q.pre;
    head_word[2] = hdr_q.post;
    head_word[3][63:32] = hdr_q.sum_bits;
    head_word[3][31] = hdr_q.bank;
    head_word[3][30] = hdr_q.first;
    head_word[3][29] = hdr_q.vtx.found;
    head_word[3][28:24] = hdr_q.vtx.bin;
    head_word[3][ErrHiW-1:0] = hdr_q.err_hi;
  end

  // a shortened record keeps its first words and ends with the sums word
  if (RecordWords == ImageWords) begin : gen_full_image
    assign burst_data = body[burst_word_q];
  end else begin : gen_short_image
    assign burst_data = (burst_word_q == LastWord) ? body[SumsWord] : body[burst_word_q];
  end

  // body words go out over the cycles after the vector, while eul_gdl still
  // holds it, so the vector is never copied
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q      <= 1'b0;
      burst_word_q <= '0;
      burst_slot_q <= '0;
    end else if (vec_take) begin
      burst_q      <= free_any;
      burst_word_q <= WordIdxW'(1);
      burst_slot_q <= free_slot;
    end else if (burst_q) begin
      burst_q      <= (burst_word_q != LastWord);
      burst_word_q <= burst_word_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec_take) begin
      err_lo_q <= (err_cnt_q != '0) ? err_head.err[NumCalLanes-1:0] : '0;
    end
  end

  // port arbitration, writes first

  assign inflight = FillW'(ram_ce_q && !ram_we_q) + FillW'(rd_valid_q);
  assign wr_body = burst_q;
  assign wr_head = !burst_q && hdr_valid_q;
  assign rd_go = !burst_q && !hdr_valid_q && (rec_cnt_q != '0)
               && ((FillW'(buf_cnt_q) + inflight - FillW'(buf_pop)) < FillW'(BufWords));
  assign rd_done = rd_go && (rd_word_q == LastWord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
    end else if (dec_keep) begin
      hdr_valid_q <= 1'b1;
    end else if (wr_head) begin
      hdr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_ce_q   <= 1'b0;
      ram_we_q   <= 1'b0;
      ram_addr_q <= '0;
      ram_last_q <= 1'b0;
    end else begin
      ram_ce_q   <= wr_body || wr_head || rd_go;
      ram_we_q   <= wr_body || wr_head;
      ram_last_q <= rd_done;
      if (wr_body) begin
        ram_addr_q <= {burst_slot_q, burst_word_q};
      end else if (wr_head) begin
        ram_addr_q <= {hdr_q.slot, WordIdxW'(0)};
      end else if (rd_go) begin
        ram_addr_q <= {rec_q[rec_rd_q], rd_word_q};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_body) begin
      ram_wdata_q <= burst_data;
    end else if (wr_head) begin
      ram_wdata_q <= head_word;
    end
  end

  eul_ram_1rw #(
      .Depth(RamDepth),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ce_i   (ram_ce_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  // record queue

  always_ff @(posedge clk_i) begin
    if (wr_head) begin
      rec_q[rec_wr_q] <= hdr_q.slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_wr_q  <= '0;
      rec_rd_q  <= '0;
      rec_cnt_q <= '0;
      rd_word_q <= '0;
    end else begin
      if (wr_head) begin
        rec_wr_q <= rec_wr_q + 1'b1;
      end
      if (rd_done) begin
        rec_rd_q <= rec_rd_q + 1'b1;
      end
      rec_cnt_q <= rec_cnt_q + RecCntW'(wr_head) - RecCntW'(rd_done);
      if (rd_done) begin
        rd_word_q <= '0;
      end else if (rd_go) begin
        rd_word_q <= rd_word_q + 1'b1;
      end
    end
  end

  // slot a record leaves is free once its last word has been read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (vec_take && free_any && (free_slot == SlotW'(s))) begin
          free_q[s] <= 1'b0;
        end else if (dec_drop && (pend_head.slot == SlotW'(s))) begin
          free_q[s] <= 1'b1;
        end else if (rd_done && (rec_q[rec_rd_q] == SlotW'(s))) begin
          free_q[s] <= 1'b1;
        end
      end
    end
  end

  // read return

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_last_q  <= 1'b0;
    end else begin
      rd_valid_q <= ram_ce_q && !ram_we_q;
      rd_last_q  <= ram_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      buf_q[buf_wr_q] <= ram_rdata;
      buf_last_q[buf_wr_q] <= rd_last_q;
    end
  end

  // output register

  assign out_load = (buf_cnt_q != '0) && (!tvalid_q || m_axis_tready_i);
  assign out_end  = beat_q == (buf_last_q[buf_rd_q] ? EndBeat : LastBeat);
  assign buf_pop  = out_load && out_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q  <= '0;
      buf_rd_q  <= '0;
      buf_cnt_q <= '0;
      beat_q    <= '0;
      tvalid_q  <= 1'b0;
      tlast_q   <= 1'b0;
    end else begin
      if (rd_valid_q) begin
        buf_wr_q <= (buf_wr_q == LastBuf) ? '0 : buf_wr_q + 1'b1;
      end
      if (buf_pop) begin
        buf_rd_q <= (buf_rd_q == LastBuf) ? '0 : buf_rd_q + 1'b1;
      end
      buf_cnt_q <= buf_cnt_q + BufCntW'(rd_valid_q) - BufCntW'(buf_pop);
      if (out_load) begin
        beat_q   <= out_end ? '0 : beat_q + 1'b1;
        tvalid_q <= 1'b1;
        tlast_q  <= buf_last_q[buf_rd_q] && out_end;
      end else if (m_axis_tready_i) begin
        tvalid_q <= 1'b0;
        tlast_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      tdata_q <= buf_q[buf_rd_q][beat_q];
    end
  end

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tdata_o = tdata_q;
  assign m_axis_tlast_o = tlast_q;

  // busy, held from the cycle after the accept to the last beat
  assign rec_done = tvalid_q && m_axis_tready_i && tlast_q;
  assign held_d = held_q + RecCntW'(dec_keep) - RecCntW'(rec_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      busy_q <= 1'b0;
    end else begin
      held_q <= held_d;
      busy_q <= (held_d >= RecCntW'(BusyAt));
    end
  end

  assign busy_o    = busy_q;
  assign records_o = 4'(held_q);

  // stream checks

`ifndef SYNTHESIS
  // cycles since the latest pulse of each input
  localparam int unsigned ErrToVector = (TVector - TLaneErr) % CyclesPerXing;
  localparam int unsigned VectorToDecision = (L1aLatency - TVector) % CyclesPerXing;

  logic [3:0] err_gap_q;
  logic [3:0] vec_gap_q;
  logic [3:0] dec_gap_q;
  logic err_seen_q;
  logic vec_seen_q;
  logic dec_seen_q;
  xnum_t dec_xnum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_gap_q  <= '0;
      vec_gap_q  <= '0;
      dec_gap_q  <= '0;
      err_seen_q <= 1'b0;
      vec_seen_q <= 1'b0;
      dec_seen_q <= 1'b0;
      dec_xnum_q <= '0;
    end else begin
      if (lane_err_i.valid) begin
        err_gap_q  <= '0;
        err_seen_q <= 1'b1;
      end else if (err_gap_q != '1) begin
        err_gap_q <= err_gap_q + 1'b1;
      end
      if (tvec_i.valid) begin
        vec_gap_q  <= '0;
        vec_seen_q <= 1'b1;
      end else if (vec_gap_q != '1) begin
        vec_gap_q <= vec_gap_q + 1'b1;
      end
      if (decision_i.valid) begin
        dec_gap_q  <= '0;
        dec_seen_q <= 1'b1;
        dec_xnum_q <= decision_i.tag.xnum;
      end else if (dec_gap_q != '1) begin
        dec_gap_q <= dec_gap_q + 1'b1;
      end
    end
  end

  // records as seen at the ports: accepts in, last beats out
  localparam int unsigned BeatW = $clog2(Beats);
  // a record waits at most for a body burst, a header write and the read
  // latency of the port and buffer
  localparam int unsigned MoveOnCycles = RecordWords + 6;

  logic port_accept;
  logic port_done;
  logic [RecCntW-1:0] port_held_q;
  logic [BeatW-1:0] port_beat_q;
  logic [Records-1:0][31:0] port_event_q;
  logic [RecPtrW-1:0] port_wr_q;
  logic [RecPtrW-1:0] port_rd_q;
  logic [3:0] port_idle_q;

  assign port_accept = decision_i.valid && decision_i.accept;
  assign port_done   = m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_held_q <= '0;
      port_beat_q <= '0;
      port_wr_q   <= '0;
      port_rd_q   <= '0;
      port_idle_q <= '0;
    end else begin
      port_held_q <= port_held_q + RecCntW'(port_accept) - RecCntW'(port_done);
      if (port_accept) begin
        port_wr_q <= port_wr_q + 1'b1;
      end
      if (port_done) begin
        port_rd_q <= port_rd_q + 1'b1;
      end
      if (m_axis_tvalid_o && m_axis_tready_i) begin
        port_beat_q <= (port_beat_q == BeatW'(Beats - 1)) ? '0 : port_beat_q + 1'b1;
      end
      if (port_held_q != '0 && !m_axis_tvalid_o && m_axis_tready_i) begin
        port_idle_q <= port_idle_q + 1'b1;
      end else begin
        port_idle_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (port_accept) begin
      port_event_q[port_wr_q] <= decision_i.event_num;
    end
  end
`endif

  `EUL_ASSERT(AxiHoldWhileStalled,
              m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(m_axis_tdata_o)
              && $stable(m_axis_tlast_o))
  `EUL_ASSERT(RecordsAtMostEight, held_q <= RecCntW'(Records))
  `EUL_ASSERT(AcceptHasRoom, decision_i.valid && decision_i.accept |-> held_q < RecCntW'(Records))
  `EUL_ASSERT(AcceptNotBusy, decision_i.valid && decision_i.accept |-> !$past(busy_o))
  `EUL_ASSERT(SlotAvailable, tvec_i.valid |-> free_any)
  `EUL_ASSERT(VectorHasLaneErrors, tvec_i.valid |-> err_cnt_q != '0)
  `EUL_ASSERT(VectorTagMatchesLaneErrors,
              tvec_i.valid && (err_cnt_q != '0) |-> tvec_i.tag.xnum == err_head.xnum)
  `EUL_ASSERT(LaneErrQueueRoom, err_push && !err_pop |-> err_cnt_q < (ErrPtrW + 1)'(ErrDepth))
  `EUL_ASSERT(VectorHeldDuringBurst, burst_q && !tvec_i.valid |-> $stable
                                     ({tvec_i.tag, tvec_i.eg, tvec_i.jet, tvec_i.mu, tvec_i.tau,
                                       tvec_i.vtx, tvec_i.sums, tvec_i.score}))
  `EUL_ASSERT(VectorNotDuringBurst, tvec_i.valid |-> !burst_q)
  `EUL_ASSERT(VertexBinZeroWhenNone, tvec_i.valid && !tvec_i.vtx.found |-> tvec_i.vtx.bin == '0)
  `EUL_ASSERT(PendingRoom, vec_take && !dec_take |-> pend_cnt_q < (PendPtrW + 1)'(PendDepth))
  `EUL_ASSERT(DecisionHasVector, decision_i.valid |-> pend_cnt_q != '0)
  `EUL_ASSERT(DecisionTagInOrder,
              decision_i.valid && (pend_cnt_q != '0) |-> decision_i.tag.xnum == pend_head.xnum)
  `EUL_ASSERT(LaneErrEveryCrossing,
              err_seen_q |-> lane_err_i.valid == (err_gap_q == 4'(CyclesPerXing - 1)))
  `EUL_ASSERT(VectorEveryCrossing,
              vec_seen_q |-> tvec_i.valid == (vec_gap_q == 4'(CyclesPerXing - 1)))
  `EUL_ASSERT(VectorAfterLaneErr, tvec_i.valid && err_seen_q |-> err_gap_q == 4'(ErrToVector - 1))
  `EUL_ASSERT(DecisionAfterVector,
              decision_i.valid && vec_seen_q |-> vec_gap_q == 4'(VectorToDecision - 1))
  `EUL_ASSERT(BusyMatchesRecords, busy_o == (records_o >= 4'(BusyAt)))
  `EUL_ASSERT(DecisionEveryCrossing,
              dec_seen_q |-> decision_i.valid == (dec_gap_q == 4'(CyclesPerXing - 1)))
  `EUL_ASSERT(
      DecisionXnumAdvances,
      decision_i.valid && dec_seen_q && !decision_i.tag.first |-> decision_i.tag.xnum == dec_xnum_q + 1'b1)
  `EUL_ASSERT(HeaderNotOverrun, decision_i.valid |-> !hdr_valid_q)
  `EUL_ASSERT(RecordQueueRoom, wr_head |-> rec_cnt_q < RecCntW'(Records))
  `EUL_ASSERT(BufferRoom, rd_valid_q && !buf_pop |-> buf_cnt_q < BufCntW'(BufWords))
  `EUL_ASSERT(SlotFreeOnce, rd_done |-> !free_q[rec_q[rec_rd_q]])
  `EUL_ASSERT(RecordLastBeat, m_axis_tvalid_o && m_axis_tlast_o |-> held_q != '0)

  // every accept leaves as one record, in order, and busy follows the records held
  `EUL_ASSERT(RecordsMatchAccepts, records_o == 4'(port_held_q))
  `EUL_ASSERT(BusyAtSixHeld, busy_o == (port_held_q >= RecCntW'(BusyAt)))
  `EUL_ASSERT(StreamOnlyWithRecord, m_axis_tvalid_o |-> port_held_q != '0)
  `EUL_ASSERT(LastOnFinalBeat,
              m_axis_tvalid_o |-> m_axis_tlast_o == (port_beat_q == BeatW'(Beats - 1)))
  `EUL_ASSERT(RecordMovesOn, 32'(port_idle_q) < MoveOnCycles)
  `EUL_ASSERT(
      RecordInOrder,
      m_axis_tvalid_o && port_beat_q == '0 |-> m_axis_tdata_o[63:32] == port_event_q[port_rd_q])

endmodule
