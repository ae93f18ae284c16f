module tb_gdl;
  import eul_pkg::*;

  localparam int NumXings = 600;
  // streams run a few crossings past the checked ones, as they never stop in the chip
  localparam int RunXings = NumXings + 8;
  localparam int T0 = 40000;
  localparam int XingsA = 250;
  localparam int XingsB = 150;
  localparam int ClearXing = 125;
  // conditions Dir0 to Dir0 + NumDir - 1 are directed conditions, each exposed alone by
  // algorithm DirAlgo0 + d; every third crossing is a directed scenario
  localparam int Dir0 = 64;
  localparam int NumDir = 42;
  localparam int DirAlgo0 = 64 - NumDir;
  localparam int NumScenarios = 66;
  // directed pairs come first, then the tau, list code and track isolation conditions
  localparam int NumDirPair = 20;
  localparam int DirTauPair = 26;
  localparam int DirSumBit = 29;
  localparam int DirReserved = 30;
  localparam int DirIsoCount = 32;
  localparam int DirIsoPair = 34;
  localparam int DirScore = 37;
  localparam int SumBitIdx = 19;
  localparam longint M2Max = 64'h0000_0000_FFFF_FFFF;
  localparam real Pi = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  eg_list_t eg_list;
  eg_cat_list_t eg;
  jet_list_t jet;
  mu_list_t mu;
  tau_list_t tau;
  sums_t sums;
  score_t score;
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
      .eg_list_i   (eg_list),
      .eg_i        (eg),
      .jet_i       (jet),
      .mu_i        (mu),
      .tau_i       (tau),
      .sums_i      (sums),
      .score_i     (score),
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
  logic [191:0] cond_img[2][128];
  logic [31:0] algo_img[2][256];

  // stimulus of every crossing
  tag_t tags[RunXings];
  eg_obj_t [NumEgSorted-1:0] egs[RunXings];
  jet_t [NumJetSorted-1:0] jets[RunXings];
  muon_t [NumMuSorted-1:0] mus[RunXings];
  tau_t [NumTauSorted-1:0] taus[RunXings];
  sums_t sumv[RunXings];
  logic signed [ScoreW-1:0] scores[RunXings];
  vtx_t vtxs[RunXings];
  int scen[RunXings];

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
  int pair_true = 0;
  int pair_false = 0;
  int tau_true = 0;
  int tau_false = 0;
  int iso_true = 0;
  int iso_false = 0;
  int score_true = 0;
  int score_false = 0;
  int score_neg_thr_true = 0;
  int score_neg_true = 0;
  int directed_checked = 0;
  int scen_seen[NumScenarios];
  longint m2_cfg[5];
  string case_fail[string];

  function automatic void fail(string name, string why);
    if (!case_fail.exists(name)) case_fail[name] = why;
    fails++;
  endfunction

  // constant tables and mass of the pair rules
  function automatic longint round_away(real x);
    return (x >= 0.0) ? longint'($floor(x + 0.5)) : -longint'($floor(-x + 0.5));
  endfunction

  function automatic longint cosh_tbl(int d);
    return round_away(1024.0 * $cosh(0.025 * d));
  endfunction

  function automatic longint cos_tbl(int q);
    return round_away(1024.0 * $cos(2.0 * Pi * q / 256.0));
  endfunction

  function automatic longint mass2(longint e1, longint e2, int deta, int dphi);
    longint v;
    v = e1 * e2 * (cosh_tbl(deta) - cos_tbl(dphi)) / 512;
    return (v > M2Max) ? M2Max : v;
  endfunction

  // list codes of a condition word, codes 3 and 5 to 7 have no objects
  function automatic int list_a(logic [191:0] w);
    return int'({w[52], w[4:3]});
  endfunction

  function automatic int list_b(logic [191:0] w);
    return int'({w[53], w[48:47]});
  endfunction

  // one list entry in common terms
  typedef struct {
    bit valid;
    longint e;
    int eta;
    int y;
    int p;
    int cat;
    int quality;
    bit iso;
  } obj_t;

  function automatic obj_t obj_of(int n, int list, int k);
    obj_t o;
    o = '{valid: 0, e: 0, eta: 0, y: 0, p: 0, cat: 0, quality: 0, iso: 0};
    if (list == 0 && k < NumEgSorted) begin
      o.valid = egs[n][k].cand.valid;
      o.e = longint'(egs[n][k].cand.et);
      o.eta = int'(egs[n][k].cand.eta);
      o.y = 4 * o.eta + 2;
      o.p = 4 * int'(egs[n][k].cand.phi) + 2;
      o.cat = int'(egs[n][k].cat);
      o.iso = egs[n][k].trk_iso;
    end else if (list == 1 && k < NumJetSorted) begin
      o.valid = jets[n][k].valid;
      o.e = longint'(jets[n][k].et);
      o.eta = int'(jets[n][k].eta);
      o.y = 8 * o.eta;
      o.p = (8 * int'(jets[n][k].phi) + 8) % 256;
    end else if (list == 2 && k < NumMuSorted) begin
      o.valid = mus[n][k].valid;
      o.e = longint'(mus[n][k].pt);
      o.eta = int'(mus[n][k].eta);
      o.y = o.eta;
      o.p = int'(mus[n][k].phi);
      o.quality = int'(mus[n][k].quality);
      o.iso = mus[n][k].iso;
    end else if (list == 4 && k < NumTauSorted) begin
      o.valid = taus[n][k].valid;
      o.e = longint'(taus[n][k].et);
      o.eta = int'(taus[n][k].eta);
      o.iso = taus[n][k].iso;
    end
    return o;
  endfunction

  function automatic bit obj_pass(obj_t o, int list, int thr, int emin, int emax, int sel);
    if (!o.valid || o.e < thr || o.eta < emin || o.eta > emax) return 0;
    if (list == 0) return ((sel >> o.cat) & 1) == 1 && (o.iso || ((sel >> 3) & 1) == 0);
    if (list == 2) return o.quality >= (sel & 15) && (o.iso || ((sel >> 4) & 1) == 0);
    if (list == 4) return o.iso || (sel & 1) == 0;
    return 1;
  endfunction

  function automatic bit pair_ref(int n, logic [191:0] w);
    int la, lb;
    la = list_a(w);
    lb = list_b(w);
    // taus form no pairs
    if (la == 4 || lb == 4) return 0;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        obj_t a, b;
        int deta, dphi, d;
        longint m2;
        if (la == lb && i == j) continue;
        a = obj_of(n, la, i);
        b = obj_of(n, lb, j);
        if (!obj_pass(a, la, int'(w[20:5]), int'(w[27:21]), int'(w[34:28]), int'(w[42:35])))
          continue;
        if (!obj_pass(b, lb, int'(w[79:64]), int'(w[86:80]), int'(w[93:87]), int'(w[63:56])))
          continue;
        deta = (a.y > b.y) ? a.y - b.y : b.y - a.y;
        d = (a.p - b.p + 256) % 256;
        dphi = (d <= 128) ? d : 256 - d;
        if (w[49] && (deta < int'(w[118:112]) || deta > int'(w[125:119]))) continue;
        if (w[50] && (dphi < int'(w[103:96]) || dphi > int'(w[111:104]))) continue;
        if (w[51]) begin
          m2 = mass2(a.e, b.e, deta, dphi);
          if (m2 < longint'(w[159:128]) || m2 > longint'(w[191:160])) continue;
        end
        return 1;
      end
    end
    return 0;
  endfunction

  // score against the threshold of bits [20:5], both taken as two's complement integers
  function automatic int as_signed16(logic [15:0] v);
    return (int'(v) >= 32768) ? int'(v) - 65536 : int'(v);
  endfunction

  function automatic bit score_ref(int n, logic [191:0] w);
    return as_signed16(16'(scores[n])) >= as_signed16(w[20:5]);
  endfunction

  // reference for one condition
  function automatic bit cond_ref(int n, int i);
    logic [191:0] w;
    int cnt, list;
    w = cond_img[tags[n].bank][i];
    list = list_a(w);
    case (int'(w[2:0]))
      0: return 0;
      3: return 1;
      2: return sumv[n].bits[w[7:3]];
      1: begin
        cnt = 0;
        // obj_of gives no object past the end of the shorter lists
        for (int k = 0; k < NumEgSorted; k++) begin
          obj_t o;
          o = obj_of(n, list, k);
          if (obj_pass(o, list, int'(w[20:5]), int'(w[27:21]), int'(w[34:28]), int'(w[42:35])))
            cnt++;
        end
        return cnt >= int'(w[46:43]);
      end
      4: return pair_ref(n, w);
      5: return score_ref(n, w);
      default: return 0;
    endcase
  endfunction

  // reference for the algorithms of crossing n, updates the prescale state
  function automatic void algo_ref(int n, output logic [63:0] pre, output logic [63:0] pass,
                                   output logic [63:0] post);
    bit c[128];
    for (int i = 0; i < 128; i++) begin
      c[i] = cond_ref(n, i);
      if (cond_img[tags[n].bank][i][2:0] == 3'd4) begin
        if (c[i]) pair_true++;
        else pair_false++;
      end
      if (cond_img[tags[n].bank][i][2:0] == 3'd1 && list_a(cond_img[tags[n].bank][i]) == 4) begin
        if (c[i]) tau_true++;
        else tau_false++;
      end
      if (cond_img[tags[n].bank][i][2:0] == 3'd1 && list_a(cond_img[tags[n].bank][i]) == 0 &&
          cond_img[tags[n].bank][i][38]) begin
        if (c[i]) iso_true++;
        else iso_false++;
      end
      if (cond_img[tags[n].bank][i][2:0] == 3'd5) begin
        if (c[i]) score_true++;
        else score_false++;
        if (c[i] && cond_img[tags[n].bank][i][20]) score_neg_thr_true++;
        if (c[i] && scores[n] < 0) score_neg_true++;
      end
    end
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
      pass[a] = 1'b0;
      p = longint'(algo_img[b][4*a+3][23:0]);
      if (pre[a] && p != 0) begin
        if (p < 256) p = 256;
        acc[a] = acc[a] + 256;
        if (acc[a] >= p) begin
          pass[a] = 1'b1;
          acc[a]  = acc[a] - p;
        end
      end
      post[a] = pass[a] & cfg[b].algo_mask[a];
    end
  endfunction

  // condition words
  function automatic int any_sel(int list);
    return (list == 0) ? 7 : 0;
  endfunction

  function automatic logic [191:0] pair_word(int la, int lb, bit deta_en, int deta_min,
                                             int deta_max, bit dphi_en, int dphi_min, int dphi_max,
                                             bit m2_en, longint m2_min, longint m2_max);
    logic [191:0] w;
    w = '0;
    w[2:0] = 3'd4;
    w[4:3] = 2'(la);
    w[52] = la[2];
    w[27:21] = 7'd0;
    w[34:28] = 7'd127;
    w[42:35] = 8'(any_sel(la));
    w[48:47] = 2'(lb);
    w[53] = lb[2];
    w[49] = deta_en;
    w[50] = dphi_en;
    w[51] = m2_en;
    w[63:56] = 8'(any_sel(lb));
    w[93:87] = 7'd127;
    w[103:96] = 8'(dphi_min);
    w[111:104] = 8'(dphi_max);
    w[118:112] = 7'(deta_min);
    w[125:119] = 7'(deta_max);
    w[159:128] = 32'(m2_min);
    w[191:160] = 32'(m2_max);
    return w;
  endfunction

  // list codes of the random conditions, taus and codes without objects included
  function automatic int pair_list();
    int r;
    r = $urandom_range(0, 19);
    return (r < 2) ? 4 : (r < 3) ? 3 : (r < 4) ? $urandom_range(5, 7) : r % 3;
  endfunction

  function automatic int count_list();
    int r;
    r = $urandom_range(0, 19);
    return (r < 6) ? 4 : (r < 7) ? 3 : (r < 8) ? $urandom_range(5, 7) : r % 3;
  endfunction

  function automatic logic [191:0] rand_pair();
    logic [191:0] w;
    int dmin, pmin, deta_max, dphi_max;
    longint mmin, mmax;
    dmin = $urandom_range(0, 24);
    pmin = $urandom_range(0, 48);
    mmin = longint'($urandom_range(0, 200000));
    deta_max = dmin + $urandom_range(0, 70);
    dphi_max = pmin + $urandom_range(0, 100);
    mmax = mmin + longint'($urandom_range(0, 4000000));
    w = pair_word(
        pair_list(),
        pair_list(),
        1'($urandom),
        dmin,
        deta_max,
        1'($urandom),
        pmin,
        dphi_max,
        1'($urandom),
        mmin,
        mmax
    );
    w[20:5] = 16'($urandom_range(0, 150));
    w[79:64] = 16'($urandom_range(0, 150));
    if ($urandom_range(0, 3) == 0) begin
      w[27:21] = 7'($urandom_range(0, 10));
      w[34:28] = 7'($urandom_range(10, 80));
      w[86:80] = 7'($urandom_range(0, 10));
      w[93:87] = 7'($urandom_range(10, 80));
      w[42:35] = 8'($urandom);
      w[63:56] = 8'($urandom);
    end
    // reserved bits are written too, and must read back as 0
    w[55:54]   = 2'($urandom);
    w[95:94]   = 2'($urandom);
    w[127:126] = 2'($urandom);
    return w;
  endfunction

  // score thresholds, most of them near the scores the crossings favour
  function automatic logic [15:0] rand_score_thr();
    int r;
    r = $urandom_range(0, 9);
    case (r)
      0: return 16'(100);
      1: return 16'(-100);
      2: return 16'(0);
      3: return 16'(-1);
      4: return 16'(-32768);
      5: return 16'(32767);
      6: return 16'($urandom);
      default: return 16'($urandom_range(0, 600) - 300);
    endcase
  endfunction

  // bits 52 and 53 stay random in the other types, which must ignore them, as must the
  // score type every field but its threshold
  function automatic logic [191:0] rand_cond();
    logic [191:0] w;
    int r, list;
    r = $urandom_range(0, 26);
    if (r >= 24) begin
      w = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      w[2:0] = 3'd5;
      w[20:5] = rand_score_thr();
      return w;
    end
    if (r >= 19) return rand_pair();
    w = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    w[2:0] = r < 12 ? 3'd1 :
        r < 15 ? 3'd2 : r < 17 ? 3'd3 : r < 18 ? 3'd0 : 3'($urandom_range(6, 7));
    if (w[2:0] == 3'd1) begin
      list = count_list();
      w[4:3] = 2'(list);
      w[52] = list[2];
      w[20:5] = 16'($urandom_range(0, 300));
      w[27:21] = 7'($urandom_range(0, 4));
      w[34:28] = 7'($urandom_range(8, 80));
      if (list == 4) begin
        w[27:21] = 7'($urandom_range(0, 5));
        w[34:28] = 7'($urandom_range(4, 10));
      end
      w[46:43] = 4'($urandom_range(0, 5));
    end
    return w;
  endfunction

  function automatic logic [191:0] score_word(int thr);
    logic [191:0] w;
    w = '0;
    w[2:0] = 3'd5;
    w[20:5] = 16'(thr);
    return w;
  endfunction

  function automatic logic [191:0] count_word(int list, int thr, int eta_min, int eta_max, int sel,
                                              int min_count);
    logic [191:0] w;
    w = '0;
    w[2:0] = 3'd1;
    w[4:3] = 2'(list);
    w[52] = list[2];
    w[20:5] = 16'(thr);
    w[27:21] = 7'(eta_min);
    w[34:28] = 7'(eta_max);
    w[42:35] = 8'(sel);
    w[46:43] = 4'(min_count);
    return w;
  endfunction

  // directed conditions, see the scenarios below
  function automatic logic [191:0] dir_cond(int d);
    logic [191:0] w;
    case (d)
      0: w = pair_word(0, 0, 1, 8, 12, 0, 0, 0, 0, 0, 0);
      1: w = pair_word(0, 0, 0, 0, 0, 1, 0, 4, 0, 0, 0);
      2: w = pair_word(2, 2, 1, 10, 20, 0, 0, 0, 0, 0, 0);
      3: w = pair_word(2, 2, 0, 0, 0, 1, 30, 40, 0, 0, 0);
      4: w = pair_word(2, 2, 0, 0, 0, 0, 0, 0, 1, m2_cfg[1], m2_cfg[3]);
      5: w = pair_word(2, 2, 0, 0, 0, 0, 0, 0, 1, m2_cfg[1] + 1, m2_cfg[3] - 1);
      6: w = pair_word(1, 1, 0, 0, 0, 0, 0, 0, 1, M2Max, M2Max);
      7: w = pair_word(1, 1, 0, 0, 0, 0, 0, 0, 1, 0, M2Max - 1);
      8: w = pair_word(0, 1, 0, 0, 0, 1, 16, 32, 0, 0, 0);
      9: begin
        w = pair_word(1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        w[20:5] = 16'd50;
        w[79:64] = 16'd30;
      end
      10: w = pair_word(0, 2, 1, 3, 5, 0, 0, 0, 0, 0, 0);
      11: w = pair_word(1, 2, 0, 0, 0, 1, 0, 8, 1, 0, 1000000);
      12: begin
        w = pair_word(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        w[20:5] = 16'd100;
      end
      13: w = pair_word(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      14: w = pair_word(3, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      15: w = pair_word(2, 0, 1, 0, 2, 0, 0, 0, 0, 0, 0);
      16: w = pair_word(2, 2, 1, 0, 127, 1, 0, 128, 1, 0, M2Max);
      17: w = pair_word(0, 0, 1, 4, 4, 1, 8, 8, 1, 0, M2Max);
      18: w = pair_word(1, 1, 1, 8, 8, 1, 0, 0, 0, 0, 0);
      19: begin
        w = pair_word(0, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        w[42:35] = 8'h02;
        w[63:56] = 8'h18;
      end
      // taus above 40: any, isolated, rows 1 to 8, row 9, row 0, eight of them
      20: w = count_word(4, 40, 0, 9, 0, 1);
      21: w = count_word(4, 40, 0, 9, 1, 1);
      22: w = count_word(4, 40, 1, 8, 0, 1);
      23: w = count_word(4, 40, 9, 9, 0, 1);
      24: w = count_word(4, 40, 0, 0, 0, 1);
      25: w = count_word(4, 40, 0, 9, 0, 8);
      // taus on either leg, or both, with every window open
      26: w = pair_word(4, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      27: w = pair_word(0, 4, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      28: w = pair_word(4, 4, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      // sum bit SumBitIdx with bit 52 set, so that list A reads as code 7
      29: begin
        w = '0;
        w[2:0] = 3'd2;
        w[7:3] = 5'(SumBitIdx);
        w[52] = 1'b1;
      end
      // code 5 has no objects, although its low bits name the jets
      30: w = count_word(5, 0, 0, 127, 0, 1);
      // the largest tau ET against an equal threshold
      31: w = count_word(4, 16383, 0, 127, 0, 1);
      // e/gamma above 30 with track isolation required: categories 0 and 1 once, any
      // category twice
      32: w = count_word(0, 30, 0, 127, 'h0B, 1);
      33: w = count_word(0, 30, 0, 127, 'h0F, 2);
      // isolation required on the e/gamma leg, as list A, as list B, and on one leg of a
      // same-list pair
      34: begin
        w = pair_word(0, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        w[42:35] = 8'h0F;
      end
      35: begin
        w = pair_word(2, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        w[63:56] = 8'h0F;
      end
      36: begin
        w = pair_word(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        w[42:35] = 8'h0F;
      end
      // score at least 100, -100, -32768, 32767 and 0, the last with every other field set
      37: w = score_word(100);
      38: w = score_word(-100);
      39: w = score_word(-32768);
      40: w = score_word(32767);
      41: begin
        w = ~192'(0);
        w[2:0] = 3'd5;
        w[20:5] = 16'd0;
      end
      default: w = '0;
    endcase
    return w;
  endfunction

  function automatic string dir_case(int d);
    if (d >= DirScore) return "score_directed";
    if (d >= DirIsoPair) return "trk_iso_pair";
    if (d >= DirIsoCount) return "trk_iso_count";
    if (d < NumDirPair) return "pair_directed";
    if (d >= DirTauPair && d < DirSumBit) return "tau_pair";
    if (d == DirSumBit) return "sum_bit_high";
    if (d == DirReserved) return "list_reserved";
    return "tau_count";
  endfunction

  // list entries of a scenario, everything else invalid
  function automatic void put_eg(int n, int k, int ring, int col, int et, int cat = 1);
    egs[n][k].cand.valid = 1'b1;
    egs[n][k].cand.eta = 5'(ring);
    egs[n][k].cand.phi = 6'(col);
    egs[n][k].cand.et = 12'(et);
    egs[n][k].cat = eg_cat_e'(cat);
  endfunction

  function automatic void put_jet(int n, int k, int eta, int phi, int et);
    jets[n][k].valid = 1'b1;
    jets[n][k].eta = 4'(eta);
    jets[n][k].phi = 5'(phi);
    jets[n][k].et = 16'(et);
  endfunction

  function automatic void put_tau(int n, int k, int row, int et, bit iso);
    taus[n][k].valid = 1'b1;
    taus[n][k].iso = iso;
    taus[n][k].eta = 4'(row);
    taus[n][k].phi = 5'(3 * k + 1);
    taus[n][k].et = 14'(et);
  endfunction

  function automatic void put_mu(int n, int k, int eta, int phi, int pt, int quality = 15,
                                 bit iso = 1);
    mus[n][k].valid = 1'b1;
    mus[n][k].eta = 7'(eta);
    mus[n][k].phi = 8'(phi);
    mus[n][k].pt = 9'(pt);
    mus[n][k].quality = 4'(quality);
    mus[n][k].iso = iso;
  endfunction

  // objects of scenario s in crossing n, and the expected values of the conditions it targets
  function automatic void scenario(int n, int s, ref int exp_d[$], ref bit exp_v[$]);
    int x;
    for (int k = 0; k < NumEgSorted; k++) egs[n][k].cand.valid = 1'b0;
    for (int k = 0; k < NumJetSorted; k++) jets[n][k].valid = 1'b0;
    for (int k = 0; k < NumMuSorted; k++) mus[n][k].valid = 1'b0;
    for (int k = 0; k < NumTauSorted; k++) taus[n][k].valid = 1'b0;
    exp_d = {};
    exp_v = {};
    case (s)
      // e/gamma delta-eta at 8, 12, 4 and 16 against [8, 12]
      0, 1, 2, 3: begin
        x = (s == 0) ? 7 : (s == 1) ? 8 : (s == 2) ? 6 : 9;
        put_eg(n, 0, 5, 10, 60);
        put_eg(n, 1, x, 10, 40);
        exp_d = {0, 13, 12, 1};
        exp_v = {s < 2, 1, 0, 1};
      end
      // the phi seam: columns 63 and 0 are 4 apart, 62 and 0 are 8 apart
      4: begin
        put_eg(n, 0, 3, 63, 50);
        put_eg(n, 1, 3, 0, 50);
        exp_d = {1, 17};
        exp_v = {1, 0};
      end
      5: begin
        put_eg(n, 0, 3, 62, 50);
        put_eg(n, 1, 3, 0, 50);
        exp_d = {1};
        exp_v = {0};
      end
      6: begin
        put_eg(n, 0, 3, 63, 50);
        put_eg(n, 1, 4, 1, 50);
        exp_d = {17, 1};
        exp_v = {1, 0};
      end
      // muon delta-eta at min-1, min, max, max+1 of [10, 20]
      7, 8, 9, 10: begin
        x = (s == 7) ? 9 : (s == 8) ? 10 : (s == 9) ? 20 : 21;
        put_mu(n, 0, 30, 100, 50);
        put_mu(n, 1, 30 + x, 100, 60);
        exp_d = {2, 3, 16};
        exp_v = {s == 8 || s == 9, 0, 1};
      end
      // muon delta-phi at min-1, min, max, max+1 of [30, 40], across the seam
      11, 12, 13, 14: begin
        x = (s == 11) ? 29 : (s == 12) ? 30 : (s == 13) ? 40 : 41;
        put_mu(n, 0, 30, 250, 50);
        put_mu(n, 1, 30, (250 + x) % 256, 60);
        exp_d = {3, 2};
        exp_v = {s == 12 || s == 13, 0};
      end
      // mass at min-1, min, inside, max, max+1
      15, 16, 17, 18, 19: begin
        put_mu(n, 0, 20, 10, 99 + s - 15);
        put_mu(n, 1, 30, 40, 200);
        exp_d = {4, 5};
        exp_v = {s >= 16 && s <= 18, s == 17};
      end
      // saturation of the mass
      20: begin
        put_jet(n, 0, 0, 0, 65535);
        put_jet(n, 1, 9, 16, 65535);
        exp_d = {6, 7};
        exp_v = {1, 0};
      end
      21: begin
        put_jet(n, 0, 0, 0, 65535);
        put_jet(n, 1, 0, 1, 1);
        exp_d = {6, 7, 18};
        exp_v = {0, 1, 0};
      end
      // a fifth entry that would pass is not a leading object
      22: begin
        for (int k = 0; k < 4; k++) put_eg(n, k, 0, k, 50);
        put_eg(n, 4, 2, 0, 50);
        exp_d = {0, 13};
        exp_v = {0, 1};
      end
      // equal-ET leaders, the only passing pair is entries 2 and 3
      23: begin
        put_eg(n, 0, 0, 0, 80);
        put_eg(n, 1, 0, 20, 80);
        put_eg(n, 2, 10, 40, 80);
        put_eg(n, 3, 12, 40, 80);
        exp_d = {0};
        exp_v = {1};
      end
      // e/gamma and jet delta-phi: 22 passes [16, 32], 14 does not
      24, 25: begin
        put_eg(n, 0, 4, 40, 70);
        put_eg(n, 2, 4, 10, 70);
        put_jet(n, 0, 2, 20, 90);
        put_jet(n, 3, 2, (s == 24) ? 7 : 6, 90);
        exp_d = {8};
        exp_v = {s == 24};
      end
      // list A jets above 50 and list B e/gamma above 30
      26, 27: begin
        put_jet(n, 0, 3, 3, (s == 26) ? 40 : 60);
        put_eg(n, 0, 5, 5, (s == 26) ? 60 : 40);
        exp_d = {9};
        exp_v = {s == 27};
      end
      // same list with unequal legs, either assignment may pass
      28, 29: begin
        put_eg(n, 0, 1, 5, (s == 28) ? 150 : 90);
        put_eg(n, 1, 2, 5, 50);
        exp_d = {12, 13};
        exp_v = {s == 28, 1};
      end
      // muon as list A against e/gamma
      30, 31: begin
        put_eg(n, 0, 5, 5, 50);
        put_mu(n, 0, (s == 30) ? 23 : 25, 22, 40);
        exp_d = {15};
        exp_v = {s == 30};
      end
      // one object per list forms no same-list pair
      32: begin
        put_eg(n, 0, 5, 5, 50);
        put_jet(n, 0, 5, 5, 50);
        put_mu(n, 0, 22, 22, 50);
        exp_d = {13, 16, 0, 2, 14};
        exp_v = {0, 0, 0, 0, 0};
      end
      // e/gamma entry 1 against muon entry 3
      33, 34: begin
        put_eg(n, 1, 3, 9, 50);
        put_mu(n, 3, (s == 33) ? 17 : 20, 9, 50);
        exp_d = {10};
        exp_v = {s == 33};
      end
      // jets side by side in eta at one phi
      35: begin
        put_jet(n, 0, 3, 5, 80);
        put_jet(n, 1, 8, 20, 70);
        put_jet(n, 2, 4, 5, 60);
        exp_d = {18};
        exp_v = {1};
      end
      // category and muon quality and isolation on the legs
      36, 37, 38: begin
        put_eg(n, 0, 5, 5, 50, (s == 38) ? 2 : 1);
        put_mu(n, 0, 30, 30, 50, 9, s != 37);
        exp_d = {19};
        exp_v = {s == 36};
      end
      // jet phi 31 sits at position 0, four quarter columns from a muon at 252
      39: begin
        put_jet(n, 1, 5, 31, 100);
        put_mu(n, 2, 40, 252, 50);
        exp_d = {11};
        exp_v = {1};
      end
      // taus at the threshold in rows 0 and 9, the one in row 9 isolated
      41: begin
        put_eg(n, 0, 5, 5, 50);
        put_jet(n, 0, 3, 3, 50);
        put_tau(n, 0, 0, 40, 0);
        put_tau(n, 1, 9, 40, 1);
        exp_d = {20, 21, 22, 23, 24, 25, 26, 27, 28, 30};
        exp_v = {1, 1, 0, 1, 1, 0, 0, 0, 0, 0};
      end
      // one below the threshold in each edge row, an unisolated one inside
      42: begin
        put_eg(n, 0, 5, 5, 50);
        put_tau(n, 0, 4, 100, 0);
        put_tau(n, 1, 0, 39, 1);
        put_tau(n, 2, 9, 39, 1);
        exp_d = {20, 21, 22, 23, 24, 26, 28};
        exp_v = {1, 0, 1, 0, 0, 0, 0};
      end
      // isolation clear and set
      43, 44: begin
        put_eg(n, 0, 5, 5, 60);
        put_tau(n, 0, 5, 60, s == 44);
        exp_d = {20, 21, 26, 27};
        exp_v = {1, s == 44, 0, 0};
      end
      // eight taus pass, including rows 0 and 9
      45: begin
        for (int k = 0; k < NumTauSorted; k++)
        put_tau(n, k, (k == 0) ? 9 : (k == 7) ? 0 : k, 50 - k, k % 2);
        exp_d = {20, 21, 22, 23, 24, 25, 28};
        exp_v = {1, 1, 1, 1, 1, 1, 0};
      end
      // the eighth tau is one below the threshold
      46: begin
        for (int k = 0; k < NumTauSorted; k++) put_tau(n, k, 5, (k == 7) ? 39 : 50, 0);
        exp_d = {20, 21, 22, 23, 24, 25};
        exp_v = {1, 0, 1, 0, 0, 0};
      end
      // track isolation: one isolated e/gamma and one not, neither, both, an isolated one of
      // category 2, and a lone isolated one without a muon
      51, 52, 53, 54, 55: begin
        put_eg(n, 0, 5, 5, 50, (s == 54) ? 2 : 1);
        egs[n][0].trk_iso = (s != 52);
        if (s != 55) begin
          put_eg(n, 1, 8, 20, 60);
          egs[n][1].trk_iso = (s == 53);
          put_mu(n, 0, 30, 30, 50);
        end
        exp_d = {32, 33, 34, 35, 36};
        case (s)
          51: exp_v = {1, 0, 1, 1, 1};
          52: exp_v = {0, 0, 0, 0, 0};
          53: exp_v = {1, 1, 1, 1, 1};
          54: exp_v = {0, 0, 1, 1, 1};
          default: exp_v = {1, 0, 0, 0, 0};
        endcase
      end
      // the top of the tau ET range
      47, 48: begin
        put_tau(n, 0, 3, (s == 47) ? 16383 : 16382, 0);
        exp_d = {31, 20};
        exp_v = {s == 47, 1};
      end
      // only the indexed sum bit set, or only it clear
      49, 50: begin
        put_jet(n, 0, 3, 3, 50);
        sumv[n].bits = (s == 49) ? 32'(1) << SumBitIdx : ~(32'(1) << SumBitIdx);
        exp_d = {29, 30};
        exp_v = {s == 49, 0};
      end
      // scores around the thresholds of 100, -100 and 0, and the ends of the score range
      56, 57, 58, 59, 60, 61, 62, 63, 64, 65: begin
        case (s)
          56: scores[n] = 99;
          57: scores[n] = 100;
          58: scores[n] = 101;
          59: scores[n] = -101;
          60: scores[n] = -100;
          61: scores[n] = -99;
          62: scores[n] = -32768;
          63: scores[n] = 32752;
          64: scores[n] = -1;
          default: scores[n] = 0;
        endcase
        exp_d = {37, 38, 39, 40, 41};
        case (s)
          56: exp_v = {0, 1, 1, 0, 1};
          57, 58, 63: exp_v = {1, 1, 1, 0, 1};
          59, 62: exp_v = {0, 0, 1, 0, 0};
          60, 61, 64: exp_v = {0, 1, 1, 0, 0};
          default: exp_v = {0, 1, 1, 0, 1};
        endcase
      end
      default: begin
        put_eg(n, 0, 5, 5, 50);
        put_eg(n, 1, 6, 5, 50);
        exp_d = {14};
        exp_v = {0};
      end
    endcase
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
  task automatic tbl_access(input logic bank, input logic we, input int addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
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
    if (waited > 20) fail("table_access", $sformatf("answer after %0d cycles", waited));
    rdata = rsp.rdata;
    req <= '0;
  endtask

  // writable bits of condition word j
  function automatic logic [31:0] cond_mask(int j);
    case (j)
      1: return 32'hFF3F_FFFF;
      2, 3: return 32'h3FFF_FFFF;
      6, 7: return 32'h0;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] cond_word(logic bank, int addr);
    if (addr % 8 >= 6) return '0;
    return cond_img[bank][addr/8][32*(addr%8)+:32];
  endfunction

  task automatic tbl_write(input logic bank, input int addr, input logic [31:0] wdata);
    logic [31:0] unused;
    tbl_access(bank, 1'b1, addr, wdata, unused);
    if (addr < 1024) begin
      if (addr % 8 < 6) cond_img[bank][addr/8][32*(addr%8)+:32] = wdata & cond_mask(addr % 8);
    end else begin
      algo_img[bank][addr-1024] = wdata & ((addr % 4 == 0) ? 32'h7F7F_7F7F : (addr % 4 == 1) ?
          32'h7F : (addr % 4 == 2) ? 32'hFFFF_FFFF : 32'h00FF_FFFF);
    end
  endtask

  task automatic tbl_check(input string name, input logic bank, input int addr);
    logic [31:0] got, exp;
    tbl_access(bank, 1'b0, addr, 32'h0, got);
    exp = (addr < 1024) ? cond_word(bank, addr) : algo_img[bank][addr-1024];
    if (got !== exp)
      fail(name, $sformatf("bank %0d word 0x%0h exp 0x%0h got 0x%0h", bank, addr, exp, got));
  endtask

  task automatic cond_write(input logic bank, input int i, input logic [191:0] w);
    for (int j = 0; j < 6; j++) tbl_write(bank, 8 * i + j, w[32*j+:32]);
    // reserved words ignore writes
    if ($urandom_range(0, 7) == 0) tbl_write(bank, 8 * i + 6 + $urandom_range(0, 1), $urandom);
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
    eg_list.valid <= 1'b0;
    eg.valid <= 1'b0;
    jet.valid <= 1'b0;
    mu.valid <= 1'b0;
    tau.valid <= 1'b0;
    sums.valid <= 1'b0;
    score.valid <= 1'b0;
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
    n = xing_at(e, TEgSorted);
    if (n >= 0) begin
      eg_list.valid <= 1'b1;
      eg_list.tag   <= tags[n];
      for (int k = 0; k < NumEgSorted; k++) eg_list.eg[k] <= egs[n][k].cand;
    end
    n = xing_at(e, TTauSorted);
    if (n >= 0) begin
      tau.valid <= 1'b1;
      tau.tag   <= tags[n];
      tau.tau   <= taus[n];
    end
    n = xing_at(e, TJetSorted);
    if (n >= 0) begin
      jet.valid <= 1'b1;
      jet.tag   <= tags[n];
      jet.jet   <= jets[n];
    end
    n = xing_at(e, TSums);
    if (n >= 0) begin
      sums <= sumv[n];
      sums.valid <= 1'b1;
      sums.tag <= tags[n];
    end
    n = xing_at(e, TScore);
    if (n >= 0) begin
      score.valid <= 1'b1;
      score.tag   <= tags[n];
      score.score <= scores[n];
    end
    n = xing_at(e, TEgCat);
    if (n >= 0) begin
      eg.valid <= 1'b1;
      eg.tag <= tags[n];
      eg.vtx <= vtxs[n];
      eg.eg <= egs[n];
    end
  end

  // checks at the sampling edge
  always @(posedge clk) begin
    int n;
    logic [63:0] pre, pass, post;
    if (rst_n && tvec.valid && xing_at(cyc, TVector) < NumXings) begin
      n = xing_at(cyc, TVector);
      vec_checked++;
      if (n < 0) fail("vector_schedule", $sformatf("vector in cycle %0d", cyc));
      else if (tvec.tag != tags[n] || tvec.eg != egs[n] || tvec.jet != jets[n] ||
               tvec.mu != mus[n] || tvec.sums.bits != sumv[n].bits || tvec.sums.et != sumv[n].et ||
               tvec.sums.mht2 != sumv[n].mht2)
        fail("vector_content", $sformatf("crossing %0d", n));
      if (n >= 0 && tvec.tau != taus[n]) fail("vector_tau", $sformatf("crossing %0d", n));
      if (n >= 0 && tvec.vtx != vtxs[n])
        fail("vector_vtx", $sformatf("crossing %0d exp %h got %h", n, vtxs[n], tvec.vtx));
      if (n >= 0 && tvec.score !== scores[n])
        fail("vector_score", $sformatf(
             "crossing %0d exp %0d got %0d", n, scores[n], tvec.score));
    end
    if (rst_n && algo.valid && xing_at(cyc, TAlgo) < NumXings) begin
      n = xing_at(cyc, TAlgo);
      algo_checked++;
      if (n < 0) begin
        fail("algo_schedule", $sformatf("result in cycle %0d", cyc));
      end else begin
        if (clear_before[n]) for (int a = 0; a < 64; a++) acc[a] = 0;
        algo_ref(n, pre, pass, post);
        pres += $countones(pre);
        passes += $countones(post);
        accepts += (post != 0);
        if (algo.tag != tags[n]) fail("algo_tag", $sformatf("crossing %0d", n));
        if (algo.pre[DirAlgo0-1:0] != pre[DirAlgo0-1:0])
          fail(n < XingsA ? "algo_pre" : "algo_pre_after_copy", $sformatf(
               "crossing %0d exp %h got %h", n, pre, algo.pre));
        for (int d = 0; d < NumDir; d++) begin
          if (algo.pre[DirAlgo0+d] != pre[DirAlgo0+d])
            fail((scen[n] < 0 && d < NumDirPair) ? "pair_random" : dir_case(d), $sformatf(
                 "crossing %0d scenario %0d condition %0d exp %h got %h",
                 n,
                 scen[n],
                 Dir0 + d,
                 pre,
                 algo.pre
                 ));
        end
        if (algo.pass != pass)
          fail("algo_pass", $sformatf("crossing %0d exp %h got %h", n, pass, algo.pass));
        if (algo.post != post)
          fail(n < XingsA ? "algo_post" : "algo_post_after_copy", $sformatf(
               "crossing %0d exp %h got %h", n, post, algo.post));
        if (algo.final_or != (post != 0)) fail("final_or", $sformatf("crossing %0d", n));
        // the reference against the intent of the directed scenario
        if (scen[n] >= 0) begin
          int exp_d[$];
          bit exp_v[$];
          scenario(n, scen[n], exp_d, exp_v);
          scen_seen[scen[n]]++;
          foreach (exp_d[k]) begin
            directed_checked++;
            if (cond_ref(n, Dir0 + exp_d[k]) != exp_v[k])
              fail(exp_d[k] < NumDirPair ? "pair_reference" : exp_d[k] >= DirScore ?
                   "score_reference" : exp_d[k] >= DirIsoCount ? "trk_iso_reference" :
                   "tau_reference", $sformatf(
                   "scenario %0d condition %0d exp %0d", scen[n], Dir0 + exp_d[k], exp_v[k]));
            if (tags[n].trig_en && algo.pre[DirAlgo0+exp_d[k]] != exp_v[k])
              fail(dir_case(exp_d[k]), $sformatf(
                   "scenario %0d condition %0d exp %0d", scen[n], Dir0 + exp_d[k], exp_v[k]));
          end
        end
      end
    end
  end

  initial begin
    logic [31:0] rd;
    int clear_wait;
    req = '0;
    score = '0;
    ps_clear = 1'b0;
    cfg = '0;
    for (int a = 0; a < 64; a++) acc[a] = 0;
    for (int s = 0; s < NumScenarios; s++) scen_seen[s] = 0;
    for (int k = 0; k < 5; k++) m2_cfg[k] = mass2(99 + k, 200, 10, 30);
    for (int k = 0; k < 4; k++)
    if (m2_cfg[k+1] <= m2_cfg[k] + 1)
      fail("pair_reference", "mass steps of the scenarios too small");

    // crossings: bank 0 first, then bank 1 from crossing XingsA, then bank 0 again
    for (int n = 0; n < RunXings; n++) begin
      int exp_d[$];
      bit exp_v[$];
      tags[n].xnum = 12'(n);
      tags[n].first = 1'(n % 37 == 0);
      tags[n].bank = 1'(n >= XingsA && n < XingsA + XingsB);
      tags[n].trig_en = 1'($urandom_range(0, 9) != 0);
      clear_before[n] = 1'b0;
      for (int k = 0; k < NumEgSorted; k++) begin
        egs[n][k] = eg_obj_t'($urandom);
        egs[n][k].cat = eg_cat_e'($urandom_range(0, 2));
        egs[n][k].cand.valid = 1'($urandom_range(0, 3) != 0);
        egs[n][k].cand.eta = 5'($urandom_range(0, 19));
        egs[n][k].cand.et = 12'($urandom_range(0, 400));
      end
      for (int k = 0; k < NumJetSorted; k++) begin
        jets[n][k] = jet_t'($urandom);
        jets[n][k].valid = 1'($urandom_range(0, 3) != 0);
        jets[n][k].eta = 4'($urandom_range(0, 9));
        jets[n][k].et = 16'($urandom_range(0, 400));
      end
      for (int k = 0; k < NumMuSorted; k++) begin
        mus[n][k] = muon_t'({$urandom, $urandom});
        mus[n][k].valid = 1'($urandom_range(0, 2) != 0);
        mus[n][k].eta = 7'($urandom_range(0, 79));
      end
      for (int k = 0; k < NumTauSorted; k++) begin
        taus[n][k] = tau_t'($urandom);
        taus[n][k].valid = 1'($urandom_range(0, 3) != 0);
        taus[n][k].eta = 4'($urandom_range(0, 9));
        taus[n][k].et = 14'($urandom_range(0, 400));
      end
      // a few crossings with objects far outside the usual ranges
      if (n % 23 == 5) begin
        for (int k = 0; k < 4; k++) begin
          jets[n][k].et = 16'($urandom_range(30000, 65535));
          egs[n][k].cand.et = 12'($urandom_range(3000, 4095));
          mus[n][k].eta = 7'($urandom_range(0, 127));
          taus[n][k].et = 14'($urandom_range(10000, 16383));
        end
      end
      sumv[n] = sums_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      case ($urandom_range(0, 3))
        0: scores[n] = ScoreW'($urandom_range(0, 65520) - 32768);
        1: scores[n] = ScoreW'(100 * ($urandom_range(0, 2) - 1) + $urandom_range(0, 2) - 1);
        default: scores[n] = ScoreW'($urandom_range(0, 600) - 300);
      endcase
      vtxs[n].found = 1'($urandom_range(0, 3) != 0);
      vtxs[n].bin = vtxs[n].found ? ZBinW'($urandom) : '0;
      scen[n] = (n % 3 == 2) ? (n / 3) % NumScenarios : -1;
      if (scen[n] >= 0) scenario(n, scen[n], exp_d, exp_v);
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
    // words of every row of both tables in both banks, RAMs start with random contents
    for (int b = 0; b < 2; b++) begin
      for (int r = 0; r < 8; r++) begin
        for (int e = 0; e < 16; e += 5) begin
          tbl_check("clear", 1'(b), 8 * (8 * e + r) + $urandom_range(0, 7));
        end
        tbl_check("clear", 1'(b), 1024 + (r << 5) + $urandom_range(3, 31));
      end
    end
    tbl_check("clear", 1'b1, 1024 + 2);
    if (!case_fail.exists("clear")) $display("TEST clear PASS");

    // list bits 52 and 53 are bits 20 and 21 of word 1, the reserved bits above them read 0
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < 4; p++) begin
        logic [31:0] got;
        logic [31:0] exp;
        tbl_access(1'(b), 1'b1, 8 * (17 + p) + 1, {8'h5A, 2'b11, 2'(p), 20'hC3A96}, got);
        tbl_access(1'(b), 1'b0, 8 * (17 + p) + 1, 32'h0, got);
        exp = {8'h5A, 2'b00, 2'(p), 20'hC3A96};
        if (got !== exp)
          fail("table_list_bits", $sformatf(
               "bank %0d condition %0d exp 0x%0h got 0x%0h", b, 17 + p, exp, got));
      end
    end
    if (!case_fail.exists("table_list_bits") && !case_fail.exists("table_access"))
      $display("TEST table_list_bits PASS");

    // load both banks before any crossing runs
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 128; i++) begin
        if (i >= Dir0 && i < Dir0 + NumDir) cond_write(1'(b), i, dir_cond(i - Dir0));
        else if (i >= Dir0) cond_write(1'(b), i, rand_pair());
        else cond_write(1'(b), i, rand_cond());
      end
      for (int a = 0; a < 64; a++) begin
        if (a >= DirAlgo0) begin
          int c;
          c = Dir0 + a - DirAlgo0;
          tbl_write(1'(b), 1024 + 4 * a, {4{8'(c)}});
          tbl_write(1'(b), 1024 + 4 * a + 1, 32'(c));
          tbl_write(1'(b), 1024 + 4 * a + 2, 32'hAAAA_AAAA);
          tbl_write(1'(b), 1024 + 4 * a + 3, 32'd256);
        end else begin
          tbl_write(1'(b), 1024 + 4 * a, $urandom);
          tbl_write(1'(b), 1024 + 4 * a + 1, $urandom);
          tbl_write(1'(b), 1024 + 4 * a + 2, $urandom);
          tbl_write(1'(b), 1024 + 4 * a + 3, rand_scale());
        end
      end
    end
    for (int k = 0; k < 128; k++) begin
      tbl_check("table_readback", 1'(k % 2), $urandom_range(0, 1023));
      tbl_check("table_readback", 1'(k % 2), 1024 + $urandom_range(0, 255));
    end
    for (int j = 0; j < 8; j++) tbl_check("table_readback", 1'b0, 8 * 100 + j);
    if (!case_fail.exists("table_readback") && !case_fail.exists("table_access"))
      $display("TEST table_readback PASS");

    if (cyc > T0) fail("setup", $sformatf("table load ran into the crossings at cycle %0d", cyc));
    // table accesses while the crossings run, in the cycles the engines leave free
    for (int k = 0; k < 40; k++) tbl_check("table_busy", 1'b1, $urandom_range(0, 1279));
    if (!case_fail.exists("table_busy")) $display("TEST table_busy PASS");

    // bank 1 becomes active, copy it into bank 0 once bank 0 has drained
    while (!copy_done && cyc < T0 + 10 * XingsA + 160) @(posedge clk);
    if (!copy_done) fail("copy", "first copy never finished");
    cond_img[0] = cond_img[1];
    algo_img[0] = algo_img[1];
    for (int k = 0; k < 64; k++) begin
      tbl_check("copy", 1'b0, $urandom_range(0, 1023));
      tbl_check("copy", 1'b0, 1024 + $urandom_range(0, 255));
    end
    // one change in the shadow after the copy, used when bank 0 is back
    tbl_write(1'b0, 1024 + 2, 32'hFFFF_FFFF);
    tbl_write(1'b0, 1024 + 3, 32'd512);
    tbl_write(1'b0, 8 * 7, 32'h0000_0003);

    // bank 0 is back, the second copy starts between the two tables' first rows
    while (!copy_done && cyc < T0 + 10 * (XingsA + XingsB) + 240) @(posedge clk);
    if (!copy_done) fail("copy", "second copy never finished");
    cond_img[1] = cond_img[0];
    algo_img[1] = algo_img[0];
    for (int k = 0; k < 64; k++) begin
      tbl_check("copy", 1'b1, $urandom_range(0, 1023));
      tbl_check("copy", 1'b1, 1024 + $urandom_range(0, 255));
    end
    tbl_check("copy", 1'b1, 1024 + 3);
    tbl_check("copy", 1'b1, 8 * 7);
    if (!case_fail.exists("copy")) $display("TEST copy PASS");

    while (cyc < T0 + 10 * NumXings + 100) @(posedge clk);

    if (algo_checked != NumXings) fail("algo_count", $sformatf("%0d results", algo_checked));
    if (vec_checked != NumXings) fail("vector_count", $sformatf("%0d vectors", vec_checked));
    if (pres < 1000 || passes < 200 || accepts < 100)
      fail("stimulus", $sformatf(
           "weak stimulus: pre %0d pass %0d accepts %0d", pres, passes, accepts));
    if (pair_true < 500 || pair_false < 500)
      fail("stimulus", $sformatf("weak pair stimulus: %0d true, %0d false", pair_true, pair_false));
    if (tau_true < 500 || tau_false < 500)
      fail("stimulus", $sformatf("weak tau stimulus: %0d true, %0d false", tau_true, tau_false));
    if (iso_true < 200 || iso_false < 200)
      fail("stimulus", $sformatf(
           "weak track isolation stimulus: %0d true, %0d false", iso_true, iso_false));
    if (score_true < 500 || score_false < 500 || score_neg_thr_true < 200 || score_neg_true < 200)
      fail("stimulus", $sformatf(
           "weak score stimulus: %0d true, %0d false, %0d true at a negative threshold, %0d true with a negative score",
           score_true, score_false, score_neg_thr_true, score_neg_true));
    for (int s = 0; s < NumScenarios; s++)
    if (scen_seen[s] < 2)
      fail("stimulus", $sformatf("scenario %0d ran %0d times", s, scen_seen[s]));
    foreach (case_fail[name]) $display("TEST %s FAIL %s", name, case_fail[name]);
    begin
      string names[$] = '{
          "algo_pre",
          "algo_post",
          "algo_pass",
          "algo_pre_after_copy",
          "algo_post_after_copy",
          "algo_tag",
          "final_or",
          "algo_schedule",
          "vector_content",
          "vector_schedule",
          "algo_count",
          "vector_count",
          "pair_directed",
          "pair_random",
          "pair_reference",
          "vector_tau",
          "vector_vtx",
          "tau_count",
          "tau_pair",
          "sum_bit_high",
          "list_reserved",
          "tau_reference",
          "trk_iso_count",
          "trk_iso_pair",
          "trk_iso_reference",
          "vector_score",
          "score_directed",
          "score_reference",
          "stimulus"
      };
      foreach (names[k]) if (!case_fail.exists(names[k])) $display("TEST %s PASS", names[k]);
    end
    $display("gdl: %0d results, %0d preliminary accepts, %0d passed, %0d crossings accepted",
             algo_checked, pres, passes, accepts);
    $display("gdl: pair conditions %0d true and %0d false, %0d directed expectations", pair_true,
             pair_false, directed_checked);
    $display("gdl: tau count conditions %0d true and %0d false", tau_true, tau_false);
    $display("gdl: e/gamma count conditions with track isolation required %0d true and %0d false",
             iso_true, iso_false);
    $display("gdl: score conditions %0d true and %0d false, %0d true at a negative threshold",
             score_true, score_false, score_neg_thr_true);
    if (fails != 0) $fatal(1, "gdl: %0d failures", fails);
    $finish;
  end

endmodule
