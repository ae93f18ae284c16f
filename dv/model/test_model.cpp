#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "eul_model.h"

using namespace eul;

namespace {

int failures = 0;

struct Check {
  std::string reason;
  void expect(bool ok, const std::string& what) {
    if (!ok && reason.empty()) reason = what;
  }
  template <typename A, typename B>
  void eq(const A& got, const B& want, const std::string& what) {
    if ((long long)got != (long long)want && reason.empty()) {
      std::ostringstream s;
      s << what << " got " << (long long)got << " want " << (long long)want;
      reason = s.str();
    }
  }
};

void run(const char* name, const std::function<void(Check&)>& body) {
  Check c;
  body(c);
  if (c.reason.empty()) {
    std::printf("TEST %s PASS\n", name);
  } else {
    std::printf("TEST %s FAIL %s\n", name, c.reason.c_str());
    ++failures;
  }
}

calc::TowerGrid empty_grid() { return calc::TowerGrid{}; }

int count_valid(const calc::EgcRows& rows) {
  int n = 0;
  for (auto& r : rows)
    for (auto& e : r) n += e.valid;
  return n;
}

int count_valid(const calc::JetRows& rows) {
  int n = 0;
  for (auto& r : rows)
    for (auto& j : r) n += j.valid;
  return n;
}

int count_valid(const calc::TauRows& rows) {
  int n = 0;
  for (auto& r : rows)
    for (auto& t : r) n += t.valid;
  return n;
}

uint32_t track_word(int quality, int phi, int eta, int z0, int code, bool valid = true) {
  return (uint32_t(valid) << 31) | (uint32_t(quality & 3) << 29) | (uint32_t(phi & 255) << 20) |
         (uint32_t(eta & 127) << 13) | (uint32_t(z0 & 31) << 8) | uint32_t(code & 255);
}

calc::Track track(int quality, int phi, int eta, int z0, int code) {
  return calc::track_from_word(track_word(quality, phi, eta, z0, code));
}

// a bench that drives the model at the pins with well-formed frames

struct Bench {
  Model m;
  Pins pins;
  uint64_t t = 0;
  bool started = false;
  uint64_t t0 = 0;
  std::array<int, kNumLanes> skew{};
  std::set<uint64_t> markers;  // crossing indices that carry an orbit marker
  std::set<uint64_t> resyncs;
  std::vector<uint16_t> xnum;  // sender view of each crossing number
  std::function<uint32_t(int lane, uint64_t crossing, int word)> payload = [](int, uint64_t, int) { return 0u; };
  std::function<void(int lane, uint64_t crossing, std::array<uint64_t, kRows>&)> corrupt;
  std::function<bool(int lane, uint64_t crossing)> silent;  // lane sends nothing for that frame
  std::set<uint64_t> busy_cycles;
  bool auto_done = true;
  std::vector<std::pair<uint64_t, uint64_t>> done_at;  // cycle of the last beat per record

  uint16_t sender_xnum(uint64_t n) {
    while (xnum.size() <= n) {
      uint64_t i = xnum.size();
      uint16_t v = i == 0 ? 0 : uint16_t((xnum.back() + 1) & 0xFFF);
      if (markers.count(i)) v = 0;
      xnum.push_back(v);
    }
    return xnum[n];
  }

  void reset(int cycles = 3) {
    pins = Pins{};
    pins.rst_n = false;
    for (int i = 0; i < cycles; ++i) edge();
    pins.rst_n = true;
  }

  // start crossings at the next edge
  void start() {
    started = true;
    t0 = t;
  }

  bool is_start(uint64_t c) const { return started && c >= t0 && (c - t0) % kXingCycles == 0; }
  uint64_t index_at(uint64_t c) const { return (c - t0) / kXingCycles; }

  void edge() {
    Pins p = pins;
    if (p.rst_n && started) {
      p.strobe = is_start(t);
      p.orbit = pins.orbit || (is_start(t) && markers.count(index_at(t)));
      p.resync = pins.resync || (is_start(t) && resyncs.count(index_at(t)));
      p.daq_busy = busy_cycles.count(t) > 0;
      for (int l = 0; l < kNumLanes; ++l) {
        int s = skew[l];
        if (t < t0 + s) {
          p.lane_word[l] = 0;
          p.lane_valid[l] = false;
          continue;
        }
        uint64_t n = (t - t0 - s) / kXingCycles;
        int k = int((t - t0 - s) % kXingCycles);
        std::array<uint32_t, kRows> pl{};
        for (int w = 0; w < kRows; ++w) pl[w] = payload(l, n, w);
        auto f = calc::make_frame(pl, sender_xnum(n));
        if (corrupt) corrupt(l, n, f);
        bool quiet = silent && silent(l, n);
        p.lane_word[l] = quiet ? 0 : f[k];
        p.lane_valid[l] = !quiet;
      }
    }
    m.step(p);
    // the stream drains one record per drain_cycles
    if (auto_done && drained < m.records.size() && t >= next_done) {
      m.record_done();
      ++drained;
      next_done = t + drain_cycles;
    }
    ++t;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) edge();
  }

  void run_to(uint64_t cycle) {
    while (t <= cycle) edge();
  }

  ApbResp wr(uint32_t a, uint32_t d, uint8_t strb = 0xF) {
    edge();
    return m.apb_write(a, d, strb);
  }
  ApbResp rd(uint32_t a) {
    edge();
    return m.apb_read(a);
  }

  size_t drained = 0;
  uint64_t next_done = 0;
  uint64_t drain_cycles = kRecordBeats;
};


// spy bench: the first crossing starts in the first active cycle (5), so t_n = 5 + 10n and the
// buffer boundary of crossing n is 19 + 10n; the marker of crossing 2 locks every lane

uint32_t spy_payload(int lane, uint64_t n, int k) {
  return 0x80000000u | (uint32_t(lane) << 20) | (uint32_t(n & 0xFFF) << 8) | uint32_t(k);
}

uint64_t xing_start(uint64_t n) { return 5 + 10 * n; }
uint64_t boundary(uint64_t n) { return 19 + 10 * n; }

void spy_setup(Bench& b, std::initializer_list<uint64_t> markers) {
  b.payload = spy_payload;
  b.reset();
  b.run(2);
  b.start();
  b.markers.insert(2);
  for (uint64_t m : markers) b.markers.insert(m);
}

// SPY_STATUS as seen by a read set up in cycle s
ApbResp spy_status(Bench& b, uint64_t s) {
  b.run_to(s);
  return b.rd(kSpyStatus);
}

uint32_t spy_status_word(int state, bool orbit, bool missed, int taken) {
  return uint32_t(state) | (uint32_t(orbit) << 2) | (uint32_t(missed) << 3) | (uint32_t(taken) << 8);
}

// ARM completing in cycle c
ApbResp spy_arm(Bench& b, uint64_t c) {
  b.run_to(c - 1);
  return b.wr(kSpyCtrl, kSpyArm);
}

uint32_t spy_word_addr(int lane) { return kSpyWindow + 8u * uint32_t(lane); }
uint32_t spy_side_addr(int lane) { return kSpyWindow + 8u * uint32_t(lane) + 4; }
uint32_t spy_part_addr(int entry, int j) { return kSpyPartBase + 16u * uint32_t(entry) + 4u * uint32_t(j); }

}  // namespace

int main() {
  // crc

  run("crc_check_value", [](Check& c) {
    const char* s = "123456789";
    c.eq(calc::crc16(reinterpret_cast<const uint8_t*>(s), std::strlen(s)), 0x29B1, "crc");
  });

  run("crc_frame_roundtrip", [](Check& c) {
    std::array<uint32_t, kRows> pl{};
    for (int k = 0; k < kRows; ++k) pl[k] = 0x9E3779B9u * (k + 1);
    auto f = calc::make_frame(pl, 0x5A5);
    uint32_t side = calc::frame_side(f);
    c.eq(side & 1, 1, "start flag");
    c.eq((side >> 1) & 0xFFF, 0x5A5, "crossing number");
    c.eq((side >> 13) & 1, 0, "reserved");
    c.eq(calc::frame_crc(f), side >> 14, "crc field");
    // the crc field sits in S[14..29], word 4 bit 34 up to word 9 bit 34
    c.eq((f[4] >> 34) & 1, (side >> 14) & 1, "crc bit 0 place");
    c.eq((f[9] >> 34) & 1, (side >> 29) & 1, "crc bit 15 place");
    // independent bit-serial reference over the 350 bits
    std::vector<bool> bits;
    for (int k = 0; k < kRows; ++k)
      for (int b = 34; b >= 0; --b) {
        int sidx = 3 * k + (b - 32);
        bool v = (f[k] >> b) & 1;
        if (b >= 32 && sidx >= 14) v = false;
        bits.push_back(v);
      }
    uint16_t crc = 0xFFFF;
    for (bool v : bits) {
      uint32_t x = (uint32_t(crc) << 1) ^ (v ? 0x10000u : 0);
      if (x & 0x10000) x ^= 0x11021;
      crc = uint16_t(x);
    }
    c.eq(crc, side >> 14, "serial reference");
    auto g = f;
    g[3] ^= 1ull << 7;
    c.expect(calc::frame_crc(g) != (calc::frame_side(g) >> 14), "flipped payload bit not seen");
  });

  // decode

  run("decode_corners", [](Check& c) {
    const int code[] = {0, 1, 63, 64, 65, 127, 128, 129, 191, 192, 193, 255};
    const int lin[] = {0, 1, 63, 64, 66, 190, 192, 196, 444, 448, 456, 952};
    for (size_t i = 0; i < sizeof(code) / sizeof(code[0]); ++i)
      c.eq(calc::decode(uint8_t(code[i])), lin[i], "code " + std::to_string(code[i]));
    for (int x = 1; x < 256; ++x) c.expect(calc::decode(uint8_t(x)) > calc::decode(uint8_t(x - 1)), "not increasing");
  });

  run("tower_gain_mask_pileup", [](Check& c) {
    calc::CodeGrid em{}, had{};
    calc::CalConfig cfg;
    cfg.occ_thr = 4;
    cfg.em_gain.fill(64);
    cfg.had_gain.fill(64);
    cfg.em_gain[3] = 128;
    em[3][10] = 255;  // 952 * 2 clamps to 1023
    had[3][10] = 5;
    em[3][11] = 100;  // 136, masked dead
    cfg.dead[3][11] = true;
    em[3][12] = 5;    // occupied, 10 after gain
    em[3][13] = 4;    // not occupied, equal to the threshold
    had[3][14] = 200; // hot, masked
    cfg.hot[3][14] = true;
    for (int col = 20; col < 22; ++col) em[3][col] = 9;  // two more occupied
    cfg.pu_em[3][1] = 3;
    cfg.pu_had[3][1] = 7;
    // four occupied towers give bin 1
    em[3][30] = 50;
    auto r = calc::calorimeter(em, had, cfg);
    c.eq(r.occ[3], 5, "occupancy excludes masked towers");
    c.eq(r.towers[3][10].em, 1023 - 3, "gain clamp then pile-up");
    c.eq(r.towers[3][10].had, 0, "had pile-up clamps at zero");
    c.eq(r.towers[3][11].em, 0, "dead tower");
    c.eq(r.towers[3][14].had, 0, "hot tower");
    c.eq(r.towers[3][12].em, 10 - 3, "gain 2");
    c.eq(r.towers[3][30].em, 100 - 3, "code 50");
    c.eq(r.occ[4], 0, "empty ring");
  });

  // e/gamma

  run("egc_seam_tie_one_candidate", [](Check& c) {
    auto g = empty_grid();
    g[5][63].em = 40;
    g[5][0].em = 40;
    calc::EgcConfig cfg;
    cfg.iso_frac = 255;
    auto rows = calc::egc(g, cfg);
    c.eq(count_valid(rows), 1, "candidates");
    const calc::EgCand& e = rows[2][31];
    c.expect(e.valid, "candidate not in row 2 block 31");
    c.eq(e.phi, 63, "phi");
    c.eq(e.eta, 5, "eta");
    c.eq(e.et, 80, "cluster takes both towers");
    c.expect(calc::egc_seed(g, 5, 63, 8) && !calc::egc_seed(g, 5, 0, 8), "seed flags");
  });

  run("egc_vertical_tie", [](Check& c) {
    auto g = empty_grid();
    g[6][20].em = 30;
    g[7][20].em = 30;
    calc::EgcConfig cfg;
    cfg.iso_frac = 255;
    auto rows = calc::egc(g, cfg);
    c.eq(count_valid(rows), 1, "candidates");
    c.expect(rows[3][10].valid && rows[3][10].eta == 6, "earlier ring wins");
  });

  run("egc_cluster_window_and_cuts", [](Check& c) {
    auto g = empty_grid();
    // seed 50 at (8,30), neighbour 20 at (8,29) pulls the window to Q1
    g[8][30].em = 50;
    g[8][29].em = 20;
    g[9][29].em = 1;
    calc::EgcConfig cfg;
    cfg.seed_thr = 8;
    cfg.had_frac = 8;
    cfg.iso_frac = 16;
    auto rows = calc::egc(g, cfg);
    c.eq(count_valid(rows), 1, "candidates");
    c.eq(rows[4][15].et, 71, "Q1 sum");

    // hadronic fraction: H = 9 with E = 71: 64 * 9 = 576 <= 8 * 71 = 568 fails
    g[9][30].had = 9;
    c.eq(count_valid(calc::egc(g, cfg)), 0, "had cut");
    g[9][30].had = 8;  // 512 <= 568 passes
    c.eq(count_valid(calc::egc(g, cfg)), 1, "had cut edge");

    // isolation: ring energy outside the cluster, 64 * I <= 16 * E
    g[9][30].had = 0;
    g[10][32].had = 17;  // I = 17 + 1 (tower (9,29) is in Q1) ... Q1 holds rings 8,9 columns 29,30
    // Q1 holds (9,29), so I = 17; 64 * 17 = 1088 <= 16 * 71 = 1136 passes
    c.eq(count_valid(calc::egc(g, cfg)), 1, "iso pass");
    g[10][32].had = 18;  // 1152 > 1136
    c.eq(count_valid(calc::egc(g, cfg)), 0, "iso fail");
    g[10][33].had = 200;  // outside the 5x5 window
    g[10][32].had = 0;
    c.eq(count_valid(calc::egc(g, cfg)), 1, "outside 5x5");
  });

  run("egc_threshold_and_edges", [](Check& c) {
    auto g = empty_grid();
    g[0][0].em = 8;  // equal to threshold, not a seed
    g[19][40].em = 9;
    calc::EgcConfig cfg;
    cfg.iso_frac = 255;
    auto rows = calc::egc(g, cfg);
    c.eq(count_valid(rows), 1, "candidates");
    c.expect(rows[9][20].valid && rows[9][20].eta == 19, "ring 19 seed");
    // at ring 19 Q0 reaches outside the grid and reads zero, Q0 wins the tie
    c.eq(rows[9][20].et, 9, "et");
  });

  // jets

  run("jets_equal_pair_8_towers_apart", [](Check& c) {
    auto g = empty_grid();
    // super-towers (4,4) and (4,8), 8 tower columns apart
    g[8][8].em = 100;
    g[8][16].em = 100;
    calc::Occupancy occ{};
    calc::JetConfig cfg;
    cfg.thr = 16;
    auto rows = calc::jets(g, occ, cfg);
    c.eq(count_valid(rows), 2, "jets");
    c.expect(rows[4][1].valid && rows[4][1].phi == 3 && rows[4][1].et == 100, "first jet at (4,3)");
    c.expect(rows[4][3].valid && rows[4][3].phi == 7 && rows[4][3].et == 100, "second jet at (4,7)");
  });

  run("jets_overlapping_windows", [](Check& c) {
    auto g = empty_grid();
    // 6 towers apart, windows overlap but central sums do not
    g[8][8].em = 100;
    g[8][14].em = 100;
    calc::Occupancy occ{};
    calc::JetConfig cfg;
    auto rows = calc::jets(g, occ, cfg);
    c.eq(count_valid(rows), 2, "jets");
    c.expect(rows[4][1].valid && rows[4][1].phi == 3, "jet at (4,3)");
    c.expect(rows[4][3].valid && rows[4][3].phi == 6, "jet at (4,6)");
    c.eq(rows[4][3].et, 100, "window of (4,6) holds columns 5 to 8");
  });

  run("jets_eta_edges_and_seam", [](Check& c) {
    auto g = empty_grid();
    g[0][62].had = 50;  // super-tower (0,31)
    g[19][2].em = 60;   // super-tower (9,1)
    calc::Occupancy occ{};
    calc::JetConfig cfg;
    auto st = calc::super_towers(g);
    c.eq(st[0][31], 50, "st (0,31)");
    auto rows = calc::jets(st, occ, cfg);
    c.eq(count_valid(rows), 2, "jets");
    // (0,30) has central rows -1,0 and columns 30,31
    c.expect(rows[0][15].valid && rows[0][15].phi == 30 && rows[0][15].et == 50, "row 0 jet");
    c.expect(rows[9][0].valid && rows[9][0].phi == 0 && rows[9][0].et == 60, "row 9 jet");
    // seam: super-tower (5,0) is central to (5,31) and (5,0), (6,31) and (6,0); (5,31) is earliest
    auto g2 = empty_grid();
    g2[10][0].em = 70;
    auto r2 = calc::jets(g2, occ, cfg);
    c.eq(count_valid(r2), 1, "seam jets");
    c.expect(r2[5][15].valid && r2[5][15].phi == 31, "seam jet at (5,31)");
  });

  run("jets_window_rows", [](Check& c) {
    calc::StGrid st{};
    st[5][5] = 100;
    st[3][5] = 10;  // row i - 2 of the window of (5,4), central to (3,4)
    st[7][5] = 1000 - 999;  // row i + 2, outside the window of (5,4)
    calc::Occupancy occ{};
    calc::JetConfig cfg;
    cfg.thr = 0;
    auto rows = calc::jets(st, occ, cfg);
    c.expect(rows[5][2].valid && rows[5][2].phi == 4, "jet at (5,4)");
    c.eq(rows[5][2].et, 110, "window rows 3 to 6");
    c.expect(rows[3][2].valid && rows[3][2].phi == 4, "jet at (3,4)");
    c.eq(rows[3][2].et, 10, "window rows 1 to 4");
    c.eq(calc::jet_central(st, 5, 4), 100u, "central rows 4 and 5");
  });

  run("jets_pileup_and_threshold", [](Check& c) {
    auto g = empty_grid();
    g[0][10].em = 200;  // super-tower (0,5), jet at (0,4)
    calc::Occupancy occ{};
    occ[0] = 40;
    occ[1] = 30;
    occ[2] = 0;
    occ[3] = 2;  // rows 0 and 1 in the window, O = 72, bin 2
    calc::JetConfig cfg;
    cfg.density[2] = 7;  // A = 32, PU = floor(32 * 7 / 16) = 14
    cfg.thr = 186;
    auto rows = calc::jets(g, occ, cfg);
    c.expect(rows[0][2].valid, "jet");
    c.eq(rows[0][2].et, 186, "et after pile-up");
    cfg.thr = 187;
    c.eq(count_valid(calc::jets(g, occ, cfg)), 0, "below threshold");
    cfg.thr = 0;
    cfg.density[2] = 255;  // PU = 510 clamps ET at 0, still a jet at threshold 0
    auto r3 = calc::jets(g, occ, cfg);
    c.expect(r3[0][2].valid && r3[0][2].et == 0, "clamped et");
  });

  // taus

  run("tau_seam_tie", [](Check& c) {
    calc::TauConfig cfg;
    calc::StGrid st{};
    st[4][31] = 50;
    st[4][0] = 50;
    auto rows = calc::taus(st, cfg);
    c.eq(count_valid(rows), 1, "one tau of the equal pair");
    const calc::Tau& t = rows[4][15];
    c.expect(t.valid && t.eta == 4 && t.phi == 31, "column 31 is earlier than column 0");
    c.eq(t.et, 100, "T is the seed plus its neighbour across the seam");
    c.eq(calc::tau_iso_energy(st, 4, 31), 0u, "I");
    c.expect(t.iso, "isolated at I = 0");
    c.expect(!calc::tau_seed(st, 4, 0, cfg.seed_thr), "column 0 loses the tie");

    st[4][0] = 51;
    rows = calc::taus(st, cfg);
    c.eq(count_valid(rows), 1, "one tau");
    c.expect(rows[4][0].valid && rows[4][0].phi == 0 && rows[4][0].et == 101, "larger column 0 wins");
    c.expect(!rows[4][15].valid, "column 31 below its later neighbour");
  });

  run("tau_rows_0_and_9", [](Check& c) {
    calc::TauConfig cfg;
    calc::StGrid st{};
    st[0][5] = 17;   // off-grid neighbours read 0
    st[9][10] = 16;  // not above the threshold
    st[9][20] = 30;
    st[8][20] = 20;  // earlier neighbour of (9,20), loses to its later neighbour
    auto rows = calc::taus(st, cfg);
    c.eq(count_valid(rows), 2, "taus");
    c.expect(rows[0][2].valid && rows[0][2].eta == 0 && rows[0][2].phi == 5 && rows[0][2].et == 17, "row 0 seed");
    c.expect(!rows[9][5].valid, "ST equal to the threshold");
    c.expect(rows[9][10].valid && rows[9][10].eta == 9 && rows[9][10].phi == 20, "row 9 seed");
    c.eq(rows[9][10].et, 50, "T with the row 8 neighbour");
    c.eq(calc::tau_iso_energy(st, 9, 20), 0u, "I over rows 8 to 10");
    c.expect(!rows[8][10].valid, "row 8 under its row 9 neighbour");

    // vertical tie across a row boundary: the earlier row is the seed
    calc::StGrid tie{};
    tie[2][7] = 40;
    tie[3][7] = 40;
    auto r2 = calc::taus(tie, cfg);
    c.eq(count_valid(r2), 1, "one tau of the vertical pair");
    c.expect(r2[2][3].valid && r2[2][3].phi == 7 && r2[2][3].et == 80, "row 2 seed");

    cfg.seed_thr = 0x1FFF;
    calc::StGrid full{};
    full[5][5] = 8184;
    c.eq(count_valid(calc::taus(full, cfg)), 0, "largest super-tower under the largest threshold");
    cfg.seed_thr = 8183;
    auto r3 = calc::taus(full, cfg);
    c.expect(r3[5][2].valid && r3[5][2].et == 8184, "one above the threshold");
  });

  run("tau_isolation_at_equality", [](Check& c) {
    calc::TauConfig cfg;  // tau_iso_frac 16
    calc::StGrid st{};
    st[5][10] = 60;
    st[5][11] = 20;  // edge neighbour, T = 80
    st[4][9] = 10;
    st[6][9] = 10;   // corners, S = 100 and I = 20
    auto rows = calc::taus(st, cfg);
    c.eq(count_valid(rows), 1, "one tau");
    const calc::Tau& t = rows[5][5];
    c.expect(t.valid && t.phi == 10, "seed");
    c.eq(calc::tau_et(st, 5, 10), 80u, "T");
    c.eq(calc::tau_iso_energy(st, 5, 10), 20u, "I");
    c.expect(t.iso, "64 * 20 = 16 * 80");

    st[6][9] = 11;  // I = 21, 1344 > 1280
    rows = calc::taus(st, cfg);
    c.expect(rows[5][5].valid && !rows[5][5].iso, "not isolated and still reported");
    c.eq(rows[5][5].et, 80, "T unchanged");

    // first of two equal edge neighbours, same T
    calc::StGrid eq{};
    eq[5][10] = 60;
    eq[4][10] = 25;
    eq[6][10] = 25;
    c.eq(calc::tau_et(eq, 5, 10), 85u, "T with a tie among edge neighbours");
    c.eq(calc::tau_iso_energy(eq, 5, 10), 25u, "I with a tie among edge neighbours");
    cfg.iso_frac = 0;
    calc::StGrid lone{};
    lone[3][3] = 40;
    c.expect(calc::taus(lone, cfg)[3][1].iso, "frac 0 and I = 0");
  });

  run("tau_sort_ties", [](Check& c) {
    calc::TauRows rows{};
    auto put = [&](int i, int j, uint16_t et) {
      calc::Tau& t = rows[i][j / 2];
      t.valid = true;
      t.eta = uint8_t(i);
      t.phi = uint8_t(j);
      t.et = et;
    };
    put(2, 10, 50);
    put(1, 18, 50);
    put(1, 6, 50);
    put(7, 0, 90);
    put(0, 30, 20);
    put(3, 3, 50);
    put(9, 31, 50);
    put(4, 4, 60);
    put(5, 5, 10);  // ninth, drops off the list
    put(6, 6, 20);
    auto s = calc::sort_taus(rows);
    const int want[8][2] = {{7, 0}, {4, 4}, {1, 6}, {1, 18}, {2, 10}, {3, 3}, {9, 31}, {0, 30}};
    for (int k = 0; k < kSortedTaus; ++k)
      c.expect(s[k].valid && s[k].eta == want[k][0] && s[k].phi == want[k][1], "entry " + std::to_string(k));
    c.eq(s[7].et, 20, "lower row first among the two at 20");

    calc::TauRows few{};
    few[3][1] = {true, true, 3, 2, 40};
    auto s2 = calc::sort_taus(few);
    c.expect(s2[0].valid && s2[0].iso && !s2[1].valid, "unused entries invalid");
  });

  run("tau_registers_and_swap", [](Check& c) {
    Bench b;
    b.reset();
    b.run(40);
    c.eq(b.rd(0x11C0).rdata, 16u, "TAU_SEED_THR shadow reset");
    c.eq(b.rd(0x21C4).rdata, 16u, "TAU_ISO_FRAC active reset");
    c.expect(!b.wr(0x11C0, 0xFFFFFFFF).err, "write TAU_SEED_THR");
    c.eq(b.rd(0x11C0).rdata, 0x1FFFu, "TAU_SEED_THR bits 12:0");
    c.expect(!b.wr(0x11C4, 0x12345, 0x1).err, "byte write TAU_ISO_FRAC");
    c.eq(b.rd(0x11C4).rdata, 0x45u, "TAU_ISO_FRAC bits 7:0");
    c.expect(b.wr(0x21C0, 1).err, "active window read-only");
    c.eq(b.m.bank(1).tau.seed_thr, 0x1FFF, "shadow bank decode");
    c.eq(b.m.bank(1).tau.iso_frac, 0x45, "shadow bank iso decode");
    c.eq(b.m.bank(0).tau.seed_thr, 16, "active bank untouched");
    b.wr(0x11C0, 40);
    b.wr(0x0004, 1);
    b.start();
    b.markers.insert(2);
    b.run_to(b.t0 + 20 + 200);
    c.expect(!b.m.swap_pending(), "copy done");
    c.eq(b.m.active_bank(), 1, "bank B active");
    c.eq(b.rd(0x21C0).rdata, 40u, "active TAU_SEED_THR");
    c.eq(b.rd(0x11C0).rdata, 40u, "copied into the shadow");
    c.eq(b.rd(0x11C4).rdata, 0x45u, "TAU_ISO_FRAC copied");
    c.eq(b.m.bank(0).tau.seed_thr, 40, "copy decode");
    const CrossingResult* x = b.m.crossing(2);
    c.expect(x && x->tag.bank == 1, "marker crossing on bank B");
  });

  run("trk_registers_and_swap", [](Check& c) {
    Bench b;
    b.reset();
    b.run(40);
    c.eq(b.rd(0x1140).rdata, 0x0404u, "TRK_WINDOW shadow reset");
    c.eq(b.rd(0x1148).rdata, 0x020003FFu, "TRK_VTX shadow reset");
    c.eq(b.rd(0x2148).rdata, 0x020003FFu, "TRK_VTX active reset");
    c.eq(b.rd(0x114C).rdata, 0x10000808u, "TRK_ISO shadow reset");
    c.eq(b.rd(0x214C).rdata, 0x10000808u, "TRK_ISO active reset");
    auto d = b.m.bank(0).trk();
    c.expect(d.vtx_pt_max == 1023 && d.vtx_qmin == 0 && d.vtx_dz == 2 && !d.assoc_match && !d.assoc_iso,
             "TRK_VTX reset fields");
    c.expect(d.iso_deta == 8 && d.iso_dphi == 8 && d.iso_qmin == 0 && d.iso_frac == 16, "TRK_ISO reset fields");

    for (uint32_t off : {0x1140u, 0x1148u, 0x114Cu}) c.expect(!b.wr(off, 0xFFFFFFFF).err, "write all ones");
    c.eq(b.rd(0x1140).rdata, 0x0003FF7Fu, "TRK_WINDOW defined bits, 18 dropped");
    c.eq(b.rd(0x1148).rdata, 0xDF0303FFu, "TRK_VTX defined bits");
    c.eq(b.rd(0x114C).rdata, 0xFF03FF7Fu, "TRK_ISO defined bits");

    b.wr(0x1140, 6u | (7u << 8) | (1u << 16) | (1u << 18));
    b.wr(0x1148, 700u | (2u << 16) | (5u << 24) | (1u << 30));
    b.wr(0x114C, 3u | (9u << 8) | (1u << 16) | (40u << 24));
    c.eq(b.rd(0x1140).rdata, 0x00010706u, "TRK_WINDOW fields");
    d = b.m.bank(1).trk();
    c.expect(d.deta == 6 && d.dphi == 7 && d.qmin == 1, "TRK_WINDOW decode, qmin from 17:16");
    c.expect(d.vtx_pt_max == 700 && d.vtx_qmin == 2 && d.vtx_dz == 5 && d.assoc_match && !d.assoc_iso,
             "TRK_VTX decode");
    c.expect(d.iso_deta == 3 && d.iso_dphi == 9 && d.iso_qmin == 1 && d.iso_frac == 40, "TRK_ISO decode");
    b.wr(0x1148, 0x80000000u, 0x8);
    c.eq(b.rd(0x1148).rdata, 0x800202BCu, "TRK_VTX byte 3");
    d = b.m.bank(1).trk();
    c.expect(!d.assoc_match && d.assoc_iso && d.vtx_dz == 0 && d.vtx_pt_max == 700, "assoc_iso at bit 31");
    c.eq(b.m.bank(0).trk().vtx_dz, 2, "active bank untouched");

    b.wr(0x0004, 1);
    b.start();
    b.markers.insert(2);
    b.run_to(b.t0 + 20 + 200);
    c.expect(!b.m.swap_pending(), "copy done");
    c.eq(b.rd(0x2148).rdata, 0x800202BCu, "active TRK_VTX");
    c.eq(b.rd(0x214C).rdata, 0x28010903u, "active TRK_ISO");
    c.eq(b.rd(0x114C).rdata, 0x28010903u, "TRK_ISO copied into the shadow");
    c.eq(b.m.bank(0).trk().iso_frac, 40, "copy decode");
  });

  // sums

  run("sum_coefficients", [](Check& c) {
    const double pi = std::acos(-1.0);
    for (int col = 0; col < 64; ++col) {
      c.eq(calc::tower_cos(col), std::lround(65536 * std::cos((col + 0.5) * 2 * pi / 64)), "K" + std::to_string(col));
      c.eq(calc::tower_sin(col), std::lround(65536 * std::sin((col + 0.5) * 2 * pi / 64)), "S" + std::to_string(col));
    }
    for (int m = 0; m < 32; ++m)
      c.eq(calc::jet_cos(m), std::lround(32768 * std::cos(m * 2 * pi / 32)), "J" + std::to_string(m));
  });

  run("sums_single_towers", [](Check& c) {
    auto g = empty_grid();
    g[4][0].em = 1000;
    g[5][32].had = 1000;
    g[6][32].em = 10;
    calc::JetRows jr{};
    calc::SumConfig cfg;
    cfg.et_thr.fill(0xFFFFFFFF);
    cfg.et_thr[0] = 2010;
    cfg.et_thr[1] = 2011;
    auto s = calc::sums(g, jr, cfg);
    c.eq(s.et, 2010, "et");
    // 1000 * 65457 - 1010 * 65457 = -654570, floor(-654570 / 65536) = -10
    c.eq(s.ex, -10, "ex floors towards minus infinity");
    // 1000 * 3216 - 1010 * 3216 = -32160 -> -1
    c.eq(s.ey, -1, "ey");
    c.eq(s.met2, 2u, "met2 = (-10 >>> 4)^2 + (-1 >>> 4)^2");
    c.eq(s.bits & 3, 1, "et threshold bits");
  });

  run("sums_jets_ht", [](Check& c) {
    calc::JetRows jr{};
    jr[2][0] = {true, 2, 0, 1000};   // m = 1
    jr[3][4] = {true, 3, 9, 15};     // below the HT jet threshold of 16
    jr[4][8] = {true, 4, 16, 16};    // m = 17
    calc::SumConfig cfg;
    for (int t = 0; t < 8; ++t) {
      cfg.et_thr[t] = cfg.ht_thr[t] = cfg.met2_thr[t] = cfg.mht2_thr[t] = 0xFFFFFFFF;
    }
    cfg.ht_thr[3] = 1016;
    cfg.mht2_thr[7] = 0;
    auto g = empty_grid();
    auto s = calc::sums(g, jr, cfg);
    c.eq(s.ht, 1016, "ht");
    // HTx = floor((1000 * 32138 + 16 * -32138) / 32768) = floor(31623792 / 32768) = 965
    c.eq(s.htx, 965, "htx");
    // HTy uses J(m-8): J(-7 mod 32) = J(25) = 6393, J(9) = -6393
    c.eq(s.hty, (1000 * 6393 - 16 * 6393) / 32768, "hty");
    int32_t a = 965 >> 4, b = s.hty >> 4;
    c.eq(s.mht2, uint32_t(a * a + b * b), "mht2");
    c.eq(s.bits, (1u << 11) | (1u << 31), "threshold bits");
  });

  // muons

  run("muon_duplicate_lanes_3_and_0", [](Check& c) {
    calc::MuonSet in{};
    in[12] = {true, 5, false, 254, 40, 30};  // lane 3
    in[0] = {true, 6, true, 1, 41, 31};      // lane 0, phi distance 3
    calc::MuonConfig cfg;
    cfg.pt_thr = {10, 20, 40, 80};
    cfg.dup_deta = 2;
    cfg.dup_dphi = 3;
    auto out = calc::muons(in, calc::StGrid{}, cfg);
    c.expect(out[12].valid, "lane 3 candidate kept");
    c.expect(!out[0].valid && out[0].duplicate, "lane 0 candidate removed, lane 3 is its a-1");
    cfg.dup_dphi = 2;
    out = calc::muons(in, calc::StGrid{}, cfg);
    c.expect(out[12].valid && out[0].valid, "phi distance 3 > 2 keeps both");
    // a larger code in lane 0 wins over lane 3
    cfg.dup_dphi = 3;
    in[0].pt = 45;
    out = calc::muons(in, calc::StGrid{}, cfg);
    c.expect(!out[12].valid && out[0].valid, "larger code wins");
    c.eq(out[0].code, 3, "code");
  });

  run("muon_no_chain_and_iso", [](Check& c) {
    calc::MuonSet in{};
    in[4] = {true, 1, false, 80, 20, 100};   // lane 1
    in[8] = {true, 1, false, 80, 20, 100};   // lane 2, removed by lane 1
    in[12] = {true, 1, false, 80, 20, 100};  // lane 3, removed by lane 2 as received
    calc::MuonConfig cfg;
    cfg.pt_thr = {1, 1, 1, 1};
    auto st = calc::StGrid{};
    st[2][10] = 30;  // eta 20 -> a = 2, phi 80 -> b = 10
    st[3][11] = 35;
    st[4][10] = 1;   // outside
    cfg.iso_thr = 64;
    auto out = calc::muons(in, st, cfg);
    c.expect(out[4].valid && !out[8].valid && !out[12].valid, "removals use the received set");
    c.expect(!out[4].isolated, "iso sum 65 > 64");
    cfg.iso_thr = 65;
    out = calc::muons(in, st, cfg);
    c.expect(out[4].isolated, "iso sum 65 <= 65");
  });

  // sorting

  run("sort_stable_desc", [](Check& c) {
    std::vector<uint32_t> key = {5, 9, 5, 7, 9, 1, 5};
    std::vector<bool> valid = {true, true, true, true, true, false, true};
    auto idx = calc::sort_desc(key, valid, 5);
    std::vector<int> want = {1, 4, 3, 0, 2};
    c.expect(idx == want, "order");
    calc::MuonSet mu{};
    mu[3] = {true, 0, false, 0, 0, 100};
    mu[1] = {true, 0, false, 0, 0, 100};
    mu[15] = {true, 0, false, 0, 0, 200};
    auto s = calc::sort_muons(mu);
    c.expect(s[0].pt == 200 && s[1].valid && s[2].valid && !s[3].valid, "muon list");
  });

  // tracks

  run("track_categories", [](Check& c) {
    calc::EgCand e{true, 10, 63, 40};  // eta_c 42, phi_c 254
    calc::TrackSet tr{};
    calc::TrkConfig cfg;  // deta 4, dphi 4, qmin 0, ratio 8/16 .. 32/16
    c.eq(calc::track_category(e, tr, cfg), 0, "no track");
    tr[5] = {true, 0, false, 2, 46, 20};  // phi distance 4 across the seam, 16*20 = 320 = 8 * 40
    c.eq(calc::track_category(e, tr, cfg), 1, "good at ratio_lo");
    tr[6] = {true, 0, false, 250, 38, 81};  // 1296 > 32 * 40 = 1280, best pT
    c.eq(calc::track_category(e, tr, cfg), 2, "mismatch");
    cfg.qmin = 1;
    c.eq(calc::track_category(e, tr, cfg), 0, "quality cut");
    calc::EgCand inv{};
    c.eq(calc::track_category(inv, tr, cfg), 0, "invalid entry");
  });


  run("track_word_decode", [](Check& c) {
    uint32_t word = (1u << 31) | (3u << 29) | (1u << 28) | (255u << 20) | (79u << 13) | (16u << 8) | 200u;
    calc::Track t = calc::track_from_word(word);
    c.expect(t.valid && t.charge, "valid and charge");
    c.eq(t.quality, 3, "quality");
    c.eq(t.phi, 255, "phi");
    c.eq(t.eta, 79, "eta");
    c.eq(t.z0, -16, "z0");
    c.eq(calc::z_bin(t), 0, "bin");
    c.eq(t.code, 200, "code");
    c.eq(t.pt, 512, "pT of code 200");
    t = calc::track_from_word((1u << 31) | (15u << 8) | 255u);
    c.eq(t.z0, 15, "z0 15");
    c.eq(calc::z_bin(t), 31, "bin 31");
    c.eq(t.pt, 952, "pT of code 255");
    c.eq(calc::track_from_word((1u << 31) | 100u).pt, 136, "pT of code 100");
    c.eq(calc::track_from_word((1u << 31) | 191u).pt, 444, "pT of code 191");
    c.expect(!calc::track_from_word(0x7FFFFFFFu).valid, "valid bit 0");
  });

  run("vertex_edge_bins", [](Check& c) {
    calc::TrkConfig cfg;
    calc::TrackSet tr{};
    auto v = calc::vertex(tr, cfg);
    c.expect(!v.found && v.bin == 0, "no track, not found, bin 0");
    tr[7] = calc::track_from_word(track_word(0, 10, 10, 4, 50, false));
    v = calc::vertex(tr, cfg);
    c.expect(!v.found && v.bin == 0, "an invalid word is no track");

    tr[7] = track(0, 10, 10, -16, 10);  // alone in bin 0
    auto h = calc::vertex_histogram(tr, cfg);
    c.eq(h[0], 10, "H[0]");
    auto w = calc::vertex_windows(h);
    c.expect(w[0] == 10 && w[1] == 10 && w[2] == 0 && w[31] == 0, "W[0] and W[1] from H[0]");
    v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 0, "bin 0 alone gives v = 0");

    tr[7] = track(0, 10, 10, -11, 10);  // bin 5
    v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 4, "bin 5 alone gives v = 4");

    tr[7] = track(0, 10, 10, 15, 7);
    tr[60] = track(0, 90, 30, 15, 9);
    h = calc::vertex_histogram(tr, cfg);
    c.eq(h[31], 16, "H[31]");
    v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 30, "bin 31 only gives v = 30");
  });

  run("vertex_equal_windows", [](Check& c) {
    calc::TrkConfig cfg;
    calc::TrackSet tr{};
    tr[0] = track(0, 0, 0, 9, 10);    // bin 25
    tr[40] = track(0, 0, 0, -6, 5);   // bin 10
    tr[79] = track(0, 0, 0, -5, 5);   // bin 11
    auto w = calc::vertex_windows(calc::vertex_histogram(tr, cfg));
    c.expect(w[9] == 5 && w[10] == 10 && w[11] == 10 && w[12] == 5, "windows around bins 10 and 11");
    c.expect(w[24] == 10 && w[25] == 10 && w[26] == 10, "windows around bin 25");
    auto v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 10, "lowest of the largest windows");
  });

  run("vertex_pt_max_and_quality", [](Check& c) {
    calc::TrkConfig cfg;
    calc::TrackSet tr{};
    tr[3] = track(0, 0, 0, -8, 155);  // bin 8, pT 300
    tr[4] = track(0, 0, 0, 4, 82);    // bin 20, pT 100
    tr[5] = track(0, 0, 0, 4, 82);
    auto v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 7, "300 in bin 8 beats 200 in bin 20");
    cfg.vtx_pt_max = 150;
    c.eq(calc::vertex_histogram(tr, cfg)[8], 150, "H[8] capped");
    v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 19, "capped at 150, bin 20 wins");
    cfg.vtx_pt_max = 0;
    c.expect(!calc::vertex(tr, cfg).found, "cap 0 finds nothing");

    cfg = calc::TrkConfig{};
    tr = calc::TrackSet{};
    tr[0] = track(2, 0, 0, -8, 40);  // bin 8
    tr[1] = track(1, 0, 0, 4, 50);   // bin 20
    cfg.vtx_qmin = 1;
    c.eq(calc::vertex(tr, cfg).bin, 19, "both counted at vtx_qmin 1");
    cfg.vtx_qmin = 2;
    v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 7, "quality 2 at vtx_qmin 2");
    cfg.vtx_qmin = 3;
    v = calc::vertex(tr, cfg);
    c.expect(!v.found && v.bin == 0, "none at vtx_qmin 3");
  });

  run("association_window", [](Check& c) {
    calc::TrkConfig cfg;  // vtx_dz 2
    calc::Vertex v{true, 10};
    auto at = [](int bin) { return track(0, 0, 0, bin - 16, 1); };
    c.expect(calc::associated(at(8), v, cfg) && calc::associated(at(12), v, cfg), "|b - v| = vtx_dz");
    c.expect(!calc::associated(at(7), v, cfg) && !calc::associated(at(13), v, cfg), "|b - v| = vtx_dz + 1");
    cfg.vtx_dz = 0;
    c.expect(calc::associated(at(10), v, cfg) && !calc::associated(at(11), v, cfg), "vtx_dz 0");
    cfg.vtx_dz = 31;
    c.expect(calc::associated(at(31), calc::Vertex{true, 0}, cfg), "vtx_dz 31");
    c.expect(!calc::associated(at(0), calc::Vertex{false, 0}, cfg), "none when not found");
  });

  // e/gamma at ring 5, column 10: eta_c 22, phi_c 42
  run("best_track_and_isolation_window", [](Check& c) {
    calc::EgCand e{true, 5, 10, 100};
    calc::TrkConfig cfg;  // match 4/4, isolation 8/8, iso_frac 16
    calc::TrackSet tr{};
    calc::Vertex none;
    tr[0] = track(0, 42, 22, 0, 50);
    tr[1] = track(0, 42, 28, 0, 25);  // isolation set only
    c.eq(calc::best_track(e, tr, none, cfg), 0, "best inside both windows");
    auto s = calc::track_iso_sum(e, tr, none, cfg);
    c.expect(s.total == 75 && s.rest == 25, "T 75, p 50 subtracted");
    c.expect(calc::track_isolated(e, tr, none, cfg), "64 * 25 = 16 * 100");
    c.eq(calc::track_category(e, tr, none, cfg), 1, "good at 16 * 50 = 8 * 100");
    tr[1] = track(0, 42, 28, 0, 26);
    c.expect(!calc::track_isolated(e, tr, none, cfg), "64 * 26 > 16 * 100");

    // best track outside the isolation window: nothing subtracted
    cfg.iso_deta = 2;
    tr = calc::TrackSet{};
    tr[0] = track(0, 42, 26, 0, 50);
    tr[1] = track(0, 42, 22, 0, 20);
    c.eq(calc::best_track(e, tr, none, cfg), 0, "best outside the isolation window");
    s = calc::track_iso_sum(e, tr, none, cfg);
    c.expect(s.total == 20 && s.rest == 20, "T 20, p 0");
    c.expect(calc::track_isolated(e, tr, none, cfg), "64 * 20 <= 16 * 100");
    cfg.iso_deta = 4;
    s = calc::track_iso_sum(e, tr, none, cfg);
    c.expect(s.total == 70 && s.rest == 20, "T 70, p 50 once inside");

    calc::EgCand inv = e;
    inv.valid = false;
    c.expect(!calc::track_isolated(inv, calc::TrackSet{}, none, cfg), "invalid entry");
  });

  run("best_track_equal_pt", [](Check& c) {
    calc::EgCand e{true, 5, 10, 100};
    calc::TrkConfig cfg;
    cfg.iso_deta = 2;
    calc::Vertex none;
    calc::TrackSet tr{};
    tr[3] = track(0, 42, 26, 0, 40);  // matching window only
    tr[7] = track(0, 42, 22, 0, 40);  // both
    c.eq(calc::best_track(e, tr, none, cfg), 7, "later index in the isolation set");
    auto s = calc::track_iso_sum(e, tr, none, cfg);
    c.expect(s.total == 40 && s.rest == 0, "p 40 subtracted");
    c.expect(calc::track_isolated(e, tr, none, cfg), "isolated");
    std::swap(tr[3], tr[7]);
    c.eq(calc::best_track(e, tr, none, cfg), 3, "earlier index in the isolation set");
    c.expect(calc::track_isolated(e, tr, none, cfg), "isolated, swapped");
    c.eq(calc::best_track(e, calc::TrackSet{}, none, cfg), -1, "no track");
  });

  run("iso_sum_saturation", [](Check& c) {
    calc::EgCand e{true, 10, 10, 4095};  // eta_c 42, phi_c 42
    calc::TrkConfig cfg;
    cfg.iso_frac = 255;
    calc::TrackSet tr{};
    for (int i = 0; i < 34; ++i) tr[i] = track(0, 42, 42, 0, 255);
    auto v = calc::vertex(tr, cfg);
    auto s = calc::track_iso_sum(e, tr, v, cfg);
    c.expect(s.total == 32368 && s.rest == 31416, "34 tracks, 34 * 952");
    tr[34] = track(0, 42, 42, 0, 255);
    s = calc::track_iso_sum(e, tr, v, cfg);
    c.expect(s.total == 32767 && s.rest == 31815, "35 tracks saturate");
    for (int i = 0; i < kTracks; ++i) tr[i] = track(0, 42, 42, 0, 255);
    v = calc::vertex(tr, cfg);
    s = calc::track_iso_sum(e, tr, v, cfg);
    c.expect(s.total == 32767 && s.rest == 31815, "80 tracks saturate");
    c.expect(!calc::track_isolated(e, tr, v, cfg), "not isolated");
    c.eq(calc::track_category(e, tr, v, cfg), 2, "16 * 952 < 8 * 4095");
  });

  run("iso_qmin_at_the_cut", [](Check& c) {
    calc::EgCand e{true, 5, 10, 100};
    calc::TrkConfig cfg;
    calc::Vertex none;
    calc::TrackSet tr{};
    tr[4] = track(2, 42, 28, 0, 26);
    cfg.iso_qmin = 2;
    c.eq(calc::track_iso_sum(e, tr, none, cfg).total, 26, "quality 2 at iso_qmin 2");
    c.expect(!calc::track_isolated(e, tr, none, cfg), "not isolated");
    cfg.iso_qmin = 3;
    c.eq(calc::track_iso_sum(e, tr, none, cfg).total, 0, "quality 2 below iso_qmin 3");
    c.expect(calc::track_isolated(e, tr, none, cfg), "isolated");
    tr[4] = track(2, 42, 22, 0, 50);
    cfg.qmin = 2;
    c.eq(calc::track_category(e, tr, none, cfg), 1, "quality 2 at qmin 2");
    cfg.qmin = 3;
    c.eq(calc::track_category(e, tr, none, cfg), 0, "quality 2 below qmin 3");
  });

  run("association_in_matching_and_isolation", [](Check& c) {
    calc::EgCand e{true, 5, 10, 100};
    calc::TrkConfig cfg;  // vtx_dz 2
    calc::TrackSet tr{};
    tr[0] = track(0, 42, 22, -6, 50);   // bin 10, both windows
    tr[1] = track(0, 42, 28, 9, 30);    // bin 25, isolation set only
    tr[2] = track(0, 200, 70, -6, 180); // bin 10, pT 400, far away
    tr[3] = track(0, 43, 23, 14, 155);  // bin 30, pT 300, both windows
    auto v = calc::vertex(tr, cfg);
    c.expect(v.found && v.bin == 9, "vertex from 450 in bin 10");
    c.expect(calc::associated(tr[0], v, cfg) && !calc::associated(tr[1], v, cfg) && !calc::associated(tr[3], v, cfg),
             "association");
    struct Want {
      bool match, iso;
      int cat;
      uint32_t total, rest;
      bool isolated;
    };
    const Want want[] = {{false, false, 2, 380, 80, false},
                         {true, false, 1, 380, 330, false},
                         {false, true, 2, 50, 50, false},
                         {true, true, 1, 50, 0, true}};
    for (auto& w : want) {
      cfg.assoc_match = w.match;
      cfg.assoc_iso = w.iso;
      std::string at = " at assoc_match " + std::to_string(w.match) + ", assoc_iso " + std::to_string(w.iso);
      c.eq(calc::track_category(e, tr, v, cfg), w.cat, "category" + at);
      auto s = calc::track_iso_sum(e, tr, v, cfg);
      c.eq(s.total, w.total, "T" + at);
      c.eq(s.rest, w.rest, "S" + at);
      c.eq(calc::track_isolated(e, tr, v, cfg), w.isolated, "trk_iso" + at);
      c.eq(calc::track_category(e, tr, cfg), w.cat, "category with its own vertex" + at);
    }
    cfg.assoc_match = true;
    cfg.vtx_dz = 0;
    c.eq(calc::track_category(e, tr, v, cfg), 0, "nothing associated at vtx_dz 0");
    c.eq(calc::track_category(e, tr, calc::Vertex{}, cfg), 0, "nothing associated without a vertex");
  });

  // decision

  run("conditions_and_truth_table", [](Check& c) {
    calc::Lists l;
    l.eg[0] = {true, 7, 3, 30};
    l.cat[0] = 1;
    l.eg[1] = {true, 12, 3, 25};
    l.cat[1] = 0;
    l.mu[0].valid = true;
    l.mu[0].pt = 20;
    l.mu[0].eta = 50;
    l.mu[0].quality = 9;
    l.mu[0].isolated = false;
    l.sum_bits = 1u << 17;
    auto count = [](int obj, int thr, int emin, int emax, int sel, int n) {
      return 1ull | (uint64_t(obj) << 3) | (uint64_t(thr) << 5) | (uint64_t(emin) << 21) | (uint64_t(emax) << 28) |
             (uint64_t(sel) << 35) | (uint64_t(n) << 43);
    };
    c.expect(calc::condition(count(0, 25, 0, 19, 0x3, 2), l), "two e/gamma of cat 0 or 1");
    c.expect(!calc::condition(count(0, 25, 0, 19, 0x2, 2), l), "only one electron");
    c.expect(!calc::condition(count(0, 25, 8, 19, 0x3, 2), l), "eta window");
    c.expect(calc::condition(count(2, 20, 50, 50, 9, 1), l), "muon quality 9");
    c.expect(!calc::condition(count(2, 20, 50, 50, 10, 1), l), "muon quality 10");
    c.expect(!calc::condition(count(2, 20, 50, 50, 0x10, 1), l), "muon isolation");
    c.expect(calc::condition(count(3, 0, 0, 0, 0, 0), l) && !calc::condition(count(3, 0, 0, 0, 0, 1), l), "none");
    c.expect(calc::condition(2 | (17 << 3), l) && !calc::condition(2 | (16 << 3), l), "sum bit");
    c.expect(calc::condition(3, l) && !calc::condition(0, l) && !calc::condition(6, l) && !calc::condition(7, l),
             "true, false, reserved");

    std::bitset<kNumConds> cb;
    cb[4] = true;
    cb[100] = true;
    calc::AlgoConfig a;
    a.cond = {4, 5, 100, 6};
    a.veto = 7;
    a.truth = 1u << 0b00101;
    c.expect(calc::algorithm(a, cb), "index {v,c3,c2,c1,c0} = 00101");
    a.veto = 100;
    c.expect(!calc::algorithm(a, cb), "veto moves the index");
  });

  run("eg_track_isolation_selection", [](Check& c) {
    auto put = [](calc::CondWord& w, int lo, int width, uint64_t v) {
      for (int b = 0; b < width; ++b)
        if ((v >> b) & 1) w[(lo + b) / 32] |= 1u << ((lo + b) % 32);
    };
    auto count = [&](int sel, int n) {
      calc::CondWord w{};
      put(w, 0, 3, 1);
      put(w, 28, 7, 127);
      put(w, 35, 8, sel);
      put(w, 43, 4, n);
      return w;
    };
    auto pair = [&](int list_a, int sel_a, int list_b, int sel_b) {
      calc::CondWord w{};
      put(w, 0, 3, 4);
      put(w, 3, 2, list_a);
      put(w, 28, 7, 127);
      put(w, 35, 8, sel_a);
      put(w, 47, 2, list_b);
      put(w, 87, 7, 127);
      put(w, 56, 8, sel_b);
      return w;
    };
    calc::Lists l;
    l.eg[0] = {true, 4, 8, 50};
    l.cat[0] = 1;
    l.trk_iso[0] = true;
    l.eg[1] = {true, 6, 9, 45};
    l.cat[1] = 1;
    l.trk_iso[1] = false;
    l.trk_iso[2] = true;  // invalid entry
    l.jet[0] = {true, 2, 5, 80};

    c.expect(calc::condition(count(0x0A, 1), l), "one isolated electron");
    c.expect(!calc::condition(count(0x0A, 2), l), "only one isolated");
    c.expect(calc::condition(count(0x02, 2), l), "bit 3 clear takes both");
    c.expect(!calc::condition(count(0x08, 1), l), "bit 3 alone selects no category");

    c.expect(calc::condition(pair(0, 0x0A, 0, 0x02), l), "leg A isolated");
    c.expect(calc::condition(pair(0, 0x02, 0, 0x0A), l), "leg B isolated");
    c.expect(!calc::condition(pair(0, 0x0A, 0, 0x0A), l), "both legs isolated");
    c.expect(calc::condition(pair(1, 0, 0, 0x0A), l), "jet and isolated e/gamma in leg B");
    c.expect(calc::condition(pair(0, 0x0A, 1, 0), l), "isolated e/gamma in leg A and jet");
    l.trk_iso[0] = false;
    c.expect(!calc::condition(count(0x0A, 1), l), "count needs trk_iso");
    c.expect(!calc::condition(pair(1, 0, 0, 0x0A), l), "leg B needs trk_iso");
    c.expect(!calc::condition(pair(0, 0x0A, 1, 0), l), "leg A needs trk_iso");
    l.trk_iso[1] = true;
    c.expect(calc::condition(pair(0, 0x0A, 1, 0), l), "entry 1 isolated");
  });

  run("prescale_exact_counts", [](Check& c) {
    const uint32_t factors[] = {256, 257, 300, 384, 511, 512, 1000, 2560, 65535, 0xFFFFFF};
    for (uint32_t p : factors) {
      uint32_t acc = 0, passed = 0;
      for (uint64_t n = 1; n <= 3000; ++n) {
        passed += calc::prescale(acc, p);
        if (passed != n * 256 / p) {
          c.expect(false, "P=" + std::to_string(p) + " N=" + std::to_string(n));
          return;
        }
      }
    }
    uint32_t acc = 0;
    int n = 0;
    for (int i = 0; i < 10; ++i) n += calc::prescale(acc, 17);
    c.eq(n, 10, "P below 256 acts as 256");
    acc = 123;
    n = 0;
    for (int i = 0; i < 10; ++i) n += calc::prescale(acc, 0);
    c.expect(n == 0 && acc == 123, "P = 0");
  });

  // cycle model

  run("reset_register_values", [](Check& c) {
    Bench b;
    b.reset();
    b.run(2);
    auto r = b.rd(0x0000);
    c.expect(!r.err && r.rdata == 0x45554C31u, "ID");
    c.eq(b.rd(0x0020).rdata, 0xFFFFFFFFu, "LANE_EN0");
    c.eq(b.rd(0x0028).rdata, 0xFFFu, "LANE_EN2");
    c.eq(b.rd(0x1064).rdata, 0x1008u, "EGC_CUTS shadow");
    c.eq(b.rd(0x2140).rdata, 0x0404u, "TRK_WINDOW active");
    c.eq(b.rd(0x20C0).rdata, 0xFFFFFFFFu, "SUM_ET_THR");
    c.eq(b.rd(0x21A0).rdata, 0u, "TCS_RULE");
    c.expect(b.rd(0x002C).err, "unmapped global");
    c.expect(b.rd(0x1054).err, "unmapped bank offset");
    c.expect(b.wr(0x0000, 1).err, "write ID");
    c.expect(b.wr(0x0030, 1).err, "write LANE_LOCK");
    c.expect(b.wr(0x2000, 1).err, "write active window");
    c.expect(!b.wr(0x1000, 0x1FF).err, "write shadow");
    c.eq(b.rd(0x1000).rdata, 0xFFu, "reserved bits");
    c.eq(b.rd(0x2000).rdata, 4u, "active untouched");
    c.expect(!b.wr(0x1004, 0x00AB, 0x1).err, "byte write");
    c.eq(b.rd(0x1004).rdata, 0x40ABu, "byte strobe");
    c.expect(b.wr(0x4000, 1, 0x7).err, "table partial strobe");
    c.expect(!b.wr(0x7000 + 4 * 3, 0xFFFFFFFF).err, "table write");
    c.eq(b.rd(0x700C).rdata, 0xFFFFFFu, "prescale field");
    b.wr(0x6004, 0xFFFFFFFF);
    c.eq(b.rd(0x6004).rdata, 0xFF3FFFFFu, "condition bits 53:52 stored, 55:54 reserved");
    b.wr(0x6008, 0xFFFFFFFF);
    b.wr(0x600C, 0xFFFFFFFF);
    c.eq(b.rd(0x6008).rdata, 0x3FFFFFFFu, "condition bits 95:94 reserved");
    c.eq(b.rd(0x600C).rdata, 0x3FFFFFFFu, "condition bits 127:126 reserved");
    auto w6 = b.wr(0x6000 + 4 * 8 * 127 + 4 * 6, 0xFFFFFFFF);
    c.expect(!w6.err, "reserved condition word takes the write");
    c.eq(b.rd(0x6000 + 4 * 8 * 127 + 4 * 6).rdata, 0u, "reserved condition word reads 0");
    c.expect(!b.rd(0x6FFC).err && b.rd(0x7000 - 0x1000 + 0x1000).err == false, "last condition word mapped");
    c.expect(b.rd(0x8000).err == false && b.rd(0x81FC).err == false, "rate counters mapped");
    c.expect(b.rd(0x8200).err, "past the rate counters");
    c.expect(b.wr(0x8000, 0).err && b.wr(0x81FC, 0).err, "rate counters are read-only");
    b.wr(0x4804, 0xFFFFFFFF);
    c.eq(b.rd(0x4804).rdata, 0xFFFFu, "pile-up word");
    c.expect(b.rd(0x4000 + 4 * 80).err, "past CAL_MASK");
    c.expect(b.rd(0x0104 + 4 * 75).err, "past LANE_STAT");
    b.run(40);
    auto s = b.rd(0x0008);
    c.eq(s.mask & 0x1F, 0x1Fu, "STATUS determinate after the clear");
    c.eq(s.rdata & 0x1F, 0u, "STATUS after clear");
  });

  // program bank B through the shadow window with a one-condition algorithm
  auto program = [](Bench& b, int algo, uint32_t prescale) {
    b.wr(0x6000, 3);                      // condition 0 true
    b.wr(0x7000 + 16 * algo + 8, 1u << 31);  // all selects on condition 0
    b.wr(0x7000 + 16 * algo + 12, prescale);
    b.wr(0x1180 + 4 * (algo / 32), 1u << (algo % 32));
  };

  auto bring_up = [&](Bench& b, uint64_t marker, bool swap) {
    b.reset();
    b.run(40);
    program(b, 0, 256);
    if (swap) b.wr(0x0004, 1);
    b.start();
    b.markers.insert(marker);
  };

  for (bool prev_tag : {false, true}) {
    std::string name = prev_tag ? "link_lock_previous_tag_number" : "link_lock_and_trigger_enable";
    run(name.c_str(), [&](Check& c) {
      Bench b;
      b.m.lock_uses_previous_tag = prev_tag;
      for (int l = 0; l < kNumLanes; ++l) b.skew[l] = l % 13;
      bring_up(b, 3, true);
      uint64_t tm = b.t0 + 30;
      b.run_to(tm + 200);
      c.expect(b.m.aligned(), "aligned");
      bool all = true;
      for (int l = 0; l < kNumLanes; ++l) {
        const LaneState& s = b.m.lane(l);
        c.expect(!s.masked && !s.sticky, "no error on a hunting lane");
        if (!s.locked) {
          c.expect(false, "lane " + std::to_string(l) + " not locked");
          break;
        }
        c.eq(s.skew, b.skew[l], "skew lane " + std::to_string(l));
      }
      c.eq(b.m.link_ready(), all, "link ready");
      for (auto& d : b.m.decisions) {
        if (d.crossing <= 3) c.expect(!d.trig_en && !d.accept, "guarded crossing " + std::to_string(d.crossing));
        c.eq(d.cycle, b.t0 + 10 * d.crossing + 96, "decision cycle");
      }
      const CrossingResult* x3 = b.m.crossing(3);
      c.expect(x3 && x3->tag.first && x3->tag.xnum == 0 && x3->tag.bank == 1, "marker crossing tag uses bank B");
      const CrossingResult* x2 = b.m.crossing(2);
      c.expect(x2 && x2->tag.bank == 0 && x2->tag.xnum == 2, "crossing before the marker uses bank A");
      bool any_accept = false;
      for (auto& d : b.m.decisions) any_accept |= d.accept;
      c.eq(any_accept, all, "accepts once enabled");
      auto st = b.rd(0x0008);
      c.eq(st.rdata & 0x1F, all ? 0x19u : 0x01u, "STATUS bank, trig-en, link ready");
      auto ls = b.rd(0x0100 + 4 * 12);
      if (prev_tag || b.m.lane(12).locked) c.eq(ls.rdata & 0x7F, 0x10u | 12u, "LANE_STAT 12");
      auto ls9 = b.rd(0x0100 + 4 * 9);
      c.eq(ls9.rdata & 0x7F, 0x10u | 9u, "LANE_STAT 9");
    });
  }

  run("swap_copy_and_pending", [&](Check& c) {
    Bench b;
    bring_up(b, 2, true);
    b.wr(0x1000, 9);  // ignored while pending
    c.expect(b.m.swap_pending(), "pending");
    uint64_t tm = b.t0 + 20;
    b.run_to(tm);
    c.eq(b.m.active_bank(), 1, "flips at the marker crossing");
    auto w = b.m.swap_clear_window();
    c.eq(w.first, tm + 86, "earliest clear");
    c.eq(w.second, tm + 146, "latest clear");
    b.run_to(tm + 50);
    auto e = b.wr(0x1004, 0x1234);
    c.expect(e.err && !e.err_open, "shadow write while pending");
    c.expect(b.rd(0x4000).err, "table read while pending");
    b.run_to(tm + 150);
    c.expect(!b.m.swap_pending(), "pending clear");
    auto r = b.rd(0x1180);
    c.expect(!r.err && r.rdata == 1 && r.mask == 0xFFFFFFFFu, "shadow holds the copy of the active bank");
    c.eq(b.rd(0x7008).rdata, 1u << 31, "table copied");
    c.eq(b.rd(0x1000).rdata, 4u, "write during pending dropped");
    auto s = b.rd(0x0008);
    c.eq(s.rdata & 3, 1u, "STATUS");
  });

  run("swap_waits_for_marker", [&](Check& c) {
    Bench b;
    b.reset();
    b.run(40);
    b.start();
    b.markers.insert(1);
    b.run(12);
    b.wr(0x0004, 1);  // after the marker crossing
    b.run(100);
    c.eq(b.m.active_bank(), 0, "no marker yet");
    c.expect(b.m.swap_pending(), "still pending");
    uint64_t next = (b.t - b.t0) / 10 + 2;
    b.markers.insert(next);
    b.run(30);
    c.eq(b.m.active_bank(), 1, "swapped at the next marker");
    const CrossingResult* x = b.m.crossing(next);
    c.expect(x && x->tag.bank == 1 && x->tag.first, "marker crossing bank");
    const CrossingResult* y = b.m.crossing(next - 1);
    c.expect(y && y->tag.bank == 0, "crossing before");
  });

  run("resync_guard_marker_same_and_next", [&](Check& c) {
    for (int delta : {0, 1, 2}) {
      Bench b;
      bring_up(b, 1, false);
      b.run_to(b.t0 + 300);
      c.expect(b.m.link_ready(), "ready before resync");
      uint64_t tn = (b.t - b.t0) / 10 + 2;
      b.resyncs.insert(tn);
      b.markers.insert(tn + delta);
      b.run_to(b.t0 + 10 * tn + 300);
      const CrossingResult* x = b.m.crossing(tn);
      c.expect(x && !x->tag.trig_en, "resync crossing guarded");
      bool later_enabled = false;
      for (auto& d : b.m.decisions)
        if (d.crossing > tn && d.trig_en) later_enabled = true;
      if (delta < 2) {
        c.expect(!later_enabled, "marker at T+" + std::to_string(delta) + " must not end the guard");
        c.expect(!b.m.aligned(), "alignment cleared by the lock drop");
      } else {
        c.expect(later_enabled, "marker at T+2 ends the guard");
        const CrossingResult* m = b.m.crossing(tn + 2);
        c.expect(m && !m->tag.trig_en, "marker crossing itself is guarded");
      }
      const CrossingResult* before = b.m.crossing(tn - 1);
      c.expect(before && before->taking_part.count() == kNumLanes, "crossing before T read with the old locks");
      const CrossingResult* at = b.m.crossing(tn);
      c.expect(at && at->taking_part.count() == 0, "crossing T read after the drop");
    }
  });

  run("failed_candidate_marks_phase_not_mask", [&](Check& c) {
    Bench b;
    // the frame of the marker crossing on lane 5 has a CRC error, so the candidate at phase 0 fails
    b.corrupt = [](int l, uint64_t n, std::array<uint64_t, kRows>& f) {
      if (l == 5 && n == 1) f[6] ^= 1ull << 9;
    };
    bring_up(b, 1, false);
    b.run_to(b.t0 + 10 + 80);
    c.expect(!b.m.lane(5).locked, "lane 5 must not lock at a bad phase");
    c.expect(b.m.lane(5).bad_phases & 1, "phase 0 marked bad");
    c.expect(!b.m.lane(5).masked && !b.m.lane(5).sticky, "hunting never masks");
    c.expect(b.m.lane(4).locked && b.m.lane(6).locked, "other lanes lock");
    c.expect(!b.m.link_ready(), "link not ready");
    auto r = b.rd(0x0040);
    c.eq(r.rdata, 0u, "LANE_ERR0");
  });

  run("frame_error_mask_and_clear", [&](Check& c) {
    Bench b;
    uint64_t bad = 30;
    b.corrupt = [&bad](int l, uint64_t n, std::array<uint64_t, kRows>& f) {
      if (l == 7 && n == bad) f[3] ^= 1;  // CRC error
    };
    b.skew[7] = 5;
    bring_up(b, 1, false);
    b.run_to(b.t0 + 10 * (bad + 3));
    const CrossingResult* x = b.m.crossing(bad);
    c.expect(x && x->lane_err[7] && x->lane_err.count() == 1, "lane error of the crossing");
    const CrossingResult* y = b.m.crossing(bad + 1);
    c.expect(y && !y->taking_part[7] && y->taking_part[6], "masked from the next crossing");
    c.expect(x && x->taking_part[7], "still used in the failing crossing");
    c.expect(b.m.lane(7).locked, "masked lane stays locked");
    b.run(4);
    auto r = b.rd(0x0040);
    c.expect((r.rdata >> 7) & 1, "LANE_ERR0 sticky");
    auto s = b.rd(0x0100 + 4 * 7);
    c.eq(s.rdata >> 16, 1u, "error count");
    b.wr(0x0040, 1u << 7);
    uint64_t wc = b.t - 1;
    b.run(30);
    c.expect(!b.m.lane(7).masked, "clear");
    uint64_t first = 0;
    for (uint64_t n = bad + 1; n < bad + 10; ++n) {
      const CrossingResult* z = b.m.crossing(n);
      if (z && z->taking_part[7]) {
        first = n;
        break;
      }
    }
    uint64_t read0 = b.t0 + 10 * first + 14;
    c.expect(first && read0 >= wc + 2 && read0 < wc + 12, "clear at the first word-0 read two cycles on");
    c.eq(b.rd(0x0100 + 4 * 7).rdata >> 16, 1u, "count kept");
  });

  run("busy_and_held_vetoes", [&](Check& c) {
    Bench b;
    bring_up(b, 1, false);
    b.auto_done = false;
    b.run_to(b.t0 + 200);
    // every enabled crossing now accepts until six records are held
    int accepts = 0, held_veto = 0;
    for (auto& d : b.m.decisions) {
      accepts += d.accept;
      held_veto += d.veto_held;
    }
    c.eq(accepts, 0, "bank A has no algorithm");
    b.wr(0x0004, 1);
    uint64_t m = (b.t - b.t0) / 10 + 2;
    b.markers.insert(m);
    uint64_t busy_x = m + 3;
    b.busy_cycles.insert(b.t0 + 10 * busy_x + 95);
    b.busy_cycles.insert(b.t0 + 10 * (busy_x + 1) + 94);  // one cycle early, no veto
    b.run_to(b.t0 + 10 * (m + 20) + 100);
    accepts = 0;
    for (auto& d : b.m.decisions) {
      if (d.crossing == busy_x) c.expect(d.final_or && !d.accept && d.veto_busy, "busy veto at t_n + 95");
      if (d.crossing == busy_x + 1) c.expect(d.accept, "busy in t_n + 94 does not veto");
      accepts += d.accept;
      held_veto += d.veto_held;
    }
    c.eq(accepts, 6, "six records held");
    c.expect(held_veto > 0, "held veto");
    c.eq(b.m.records.size(), 6u, "records");
    c.eq(b.m.records[5].beat[0] >> 32, 5u, "event number");
    auto dc = b.rd(0x001C);
    c.expect(dc.rdata > 0, "DEAD_CNT");
    c.eq(b.rd(0x0018).rdata, 6u, "EVENT_CNT");
    c.eq((b.rd(0x0008).rdata >> 8) & 15, 6u, "records held");
    // release one record and the next crossing accepts
    b.m.record_done();
    size_t before = b.m.records.size();
    b.run(30);
    c.eq(b.m.records.size(), before + 1, "accept after release");
  });

  run("trigger_rule", [&](Check& c) {
    Bench b;
    b.drain_cycles = 1;
    bring_up(b, 1, true);
    b.run_to(b.t0 + 10 * 30);
    // at most 2 accepts in the 4 earlier crossings, in bank A after the copy
    c.expect(!b.wr(0x11A0, (2u << 16) | 5).err, "rule write");
    b.wr(0x0004, 1);
    uint64_t m = (b.t - b.t0) / 10 + 2;
    b.markers.insert(m);
    b.run_to(b.t0 + 10 * (m + 30) + 100);
    std::vector<int> acc;
    for (auto& d : b.m.decisions)
      if (d.crossing >= m) acc.push_back(d.accept);
    // pattern: two accepts, two vetoed, repeating
    bool ok = acc.size() > 12;
    for (size_t i = 0; i + 1 < acc.size() && ok; ++i) {
      int n = 0;
      for (size_t j = (i >= 4 ? i - 4 : 0); j < i; ++j) n += acc[j];
      if (i >= 4 && acc[i] != (n < 2)) ok = false;
    }
    c.expect(ok, "rule window 5 count 2");
    // the crossings before the swap all accepted, so the pattern starts with three vetoes
    c.expect(acc.size() > 8 && !acc[0] && !acc[1] && !acc[2] && acc[3] && acc[4] && !acc[5] && !acc[6] && !acc[7] && acc[8],
             "start of pattern");
  });

  run("record_layout", [&](Check& c) {
    Bench b;
    b.payload = [](int l, uint64_t, int k) -> uint32_t {
      if (l == 20 && k == 3) return 60;                 // EM code 60, ring 6, column 20
      if (l == 72 && k == 0) return (1u << 31) | (3u << 27) | (1u << 26) | (10u << 18) | (33u << 11);
      if (l == 72 && k == 1) return 77;
      return 0;
    };
    bring_up(b, 1, true);
    b.run_to(b.t0 + 10 * 40);
    c.expect(!b.m.records.empty(), "records");
    if (b.m.records.empty()) return;
    const Record& r = b.m.records.front();
    uint64_t eg = r.beat[5] & 0xFFFFFFFF;
    // no track near it, so S = 0 and the entry is track-isolated
    c.eq(eg, (1ull << 31) | (6ull << 24) | (20ull << 18) | (1ull << 17) | 60ull, "e/gamma word");
    c.eq(r.beat[3] >> 24 & 0x3F, 0u, "no vertex, bin 0");
    uint64_t mu = r.beat[17] & 0xFFFFFFFF;
    c.eq(mu, (1ull << 31) | (1ull << 30) | (1ull << 29) | (3ull << 25) | (33ull << 18) | (10ull << 10) | 77ull, "muon word");
    c.eq(r.beat[21] & 0xFFFFFFFF, 60u, "ET");
    c.eq(r.beat[3] >> 31 & 1, 1u, "bank");
    c.eq(r.beat[1], 1u, "algo pre");
    c.eq(r.beat[2], 1u, "algo post");
    int32_t ex = int32_t(r.beat[22] & 0xFFFFFFFF);
    c.eq(ex, (60 * calc::tower_cos(20)) >> 16, "Ex");
    // super-tower (3,10) holds the 60, a tau with T = 60 and I = 0
    c.eq(r.beat[24], (1ull << 31) | (1ull << 30) | (3ull << 25) | (10ull << 20) | 60ull, "tau word");
    c.expect(!r.beat[25] && !r.beat[26] && !r.beat[27], "invalid tau entries are 0");
    c.eq(r.beat[28], 0u, "score of cleared trees");
    c.eq(kRecordBeats, 29, "record beats");
  });

  // e/gamma at ring 6, column 20 (eta_c 26, phi_c 82) with E = 60, and tracks in z bin 11
  auto track_payload = [](int l, uint64_t, int k) -> uint32_t {
    if (l == 20 && k == 3) return 60;
    if (l == 64 && k == 0) return track_word(1, 82, 26, -5, 40);
    if (l == 65 && k == 5) return track_word(0, 82, 32, -5, 20);           // isolation set only
    if (l == 71 && k == 9) return track_word(3, 82, 26, 15, 255, false);   // not a track
    return 0;
  };

  run("record_track_bits", [&](Check& c) {
    Bench b;
    b.payload = track_payload;
    bring_up(b, 1, true);
    b.run_to(b.t0 + 10 * 40);
    c.expect(!b.m.records.empty(), "records");
    if (b.m.records.empty()) return;
    const Record& r = b.m.records.front();
    // good match at 16 * 40 = 640, S = 60 - 40 = 20 and 64 * 20 > 16 * 60
    c.eq(r.beat[5] & 0xFFFFFFFF, (1ull << 31) | (1ull << 29) | (6ull << 24) | (20ull << 18) | 60ull, "e/gamma word");
    c.eq(r.beat[3] >> 24 & 0x3F, 0x20u | 10u, "vertex found at bin 10");
    c.eq(r.beat[3] & 0xFFF, 0u, "no lane error");
    const CrossingResult* x = b.m.crossing(20);
    c.expect(x && x->lists.vtx.found && x->lists.vtx.bin == 10 && !x->lists.trk_iso[0] && x->lists.cat[0] == 1,
             "stored lists");
  });

  run("track_settings_follow_crossing_bank", [&](Check& c) {
    Bench b;
    b.payload = track_payload;
    b.reset();
    b.run(40);
    program(b, 0, 256);
    b.wr(0x1148, 0x3FFu | (1u << 30));  // vtx_dz 0, assoc_match
    b.start();
    b.markers.insert(1);
    b.markers.insert(15);
    b.run_to(b.t0 + 10 * 8);
    b.wr(0x0004, 1);
    b.run_to(b.t0 + 10 * 40);
    const CrossingResult* a = b.m.crossing(10);
    const CrossingResult* x = b.m.crossing(20);
    c.expect(a && x, "crossings stored");
    if (!a || !x) return;
    c.expect(a->taking_part[20] && a->taking_part[64] && a->taking_part[65], "lanes take part before the swap");
    c.expect(a->tag.bank == 0 && x->tag.bank == 1, "banks");
    c.eq(a->lists.cat[0], 1, "bank A matches any z");
    c.eq(x->lists.cat[0], 0, "bank B needs association, bin 11 against v = 10 at vtx_dz 0");
    c.expect(x->lists.vtx.found && x->lists.vtx.bin == 10, "vertex in bank B");
    c.expect(!b.m.records.empty(), "records");
    if (b.m.records.empty()) return;
    const Record& r = b.m.records.back();
    c.eq(r.beat[3] >> 31 & 1, 1u, "record of bank B");
    c.eq(r.beat[5] & 0xFFFFFFFF, (1ull << 31) | (6ull << 24) | (20ull << 18) | 60ull, "no-track category");
  });

  run("strobe_and_marker_events", [&](Check& c) {
    Bench b;
    b.reset();
    b.run(5);
    b.start();
    b.run(25);
    b.pins.orbit = true;  // off a crossing start
    b.run(1);
    b.pins.orbit = false;
    b.run(2);
    c.eq(b.rd(0x000C).rdata & 7, 1u, "MARKER_OFF");
    b.run(20);
    c.eq(b.m.crossing(3)->tag.first, true, "applied at the next start");
    c.eq(b.rd(0x0014).rdata, 1u, "orbit");
    b.wr(0x000C, 1);
    b.run(2);
    c.eq(b.rd(0x000C).rdata & 7, 0u, "cleared");
  });

  run("reset_synchronizer", [&](Check& c) {
    Bench b;
    b.reset();
    // rst_ni is high from edge a = b.t; the strobe at a + 1 is ignored and the one at a + 2 starts
    uint64_t a = b.t;
    b.pins.strobe = true;
    b.edge();
    b.edge();
    c.expect(!b.m.started(), "strobe ignored during the synchronizer");
    b.edge();
    b.pins.strobe = false;
    c.expect(b.m.started() && b.m.crossing(0) && b.m.crossing(0)->tag.start == a + 2, "first crossing at a + 2");
    b.run(12);
    // the strobe stayed low at a + 12
    c.eq(b.rd(0x000C).rdata & 4, 4u, "STROBE_ERR for a missing strobe");
    b.pins.rst_n = false;
    b.edge();
    c.expect(b.m.in_reset() && !b.m.started(), "reset at once");
  });

  run("prescale_through_decisions", [&](Check& c) {
    Bench b;
    b.drain_cycles = 1;
    b.reset();
    b.run(40);
    program(b, 9, 640);
    b.wr(0x0004, 1);
    b.start();
    b.markers.insert(1);
    b.run_to(b.t0 + 10 * 120);
    uint64_t n = 0, passed = 0;
    bool ok = true;
    for (auto& d : b.m.decisions) {
      if (!d.trig_en) continue;
      ++n;
      passed += (d.algo_post >> 9) & 1;
      if (((d.algo_pre >> 9) & 1) != 1) ok = false;
      if (passed != n * 256 / 640) ok = false;
    }
    c.expect(n > 50, "enabled crossings");
    c.expect(ok, "floor(N * 256 / 640) after every crossing");
    // PS_CLEAR restarts the accumulator
    b.wr(0x0004, 2);
    b.run(2);
    uint64_t first = b.m.decisions.size();
    b.run(10 * 12);
    int p = 0;
    for (size_t i = first; i < b.m.decisions.size() && i < first + 5; ++i) p += (b.m.decisions[i].algo_post >> 9) & 1;
    c.expect(p >= 1, "passes after PS_CLEAR");
  });

  run("counters_and_clear", [&](Check& c) {
    Bench b;
    b.drain_cycles = 1;
    bring_up(b, 1, true);
    b.run_to(b.t0 + 10 * 40);
    uint64_t acc = 0;
    for (auto& d : b.m.decisions) acc += d.accept;
    auto r = b.rd(0x0018);
    c.expect(acc > 20, "accepts");
    c.expect((r.rdata & r.mask) == (uint32_t(acc) & r.mask) || (r.rdata & r.mask) == (uint32_t(acc - 1) & r.mask),
             "EVENT_CNT");
    b.wr(0x0004, 4);
    b.run(3);
    // an accept in flight may land either side of the clear
    auto z = b.rd(0x0018);
    c.expect((z.rdata & z.mask) <= 1, "EVENT_CNT cleared");
    size_t before = b.m.records.size();
    b.run(20);
    c.expect(b.m.records.size() > before && (b.m.records.back().beat[0] >> 32) < 4, "event number restarts");
  });

  run("lane_enable_taking_part", [&](Check& c) {
    Bench b;
    b.payload = [](int l, uint64_t, int k) -> uint32_t { return (l == 3 && k == 0) ? 0x30u : 0u; };
    bring_up(b, 1, true);
    b.run_to(b.t0 + 10 * 20);
    const CrossingResult* x19 = b.m.crossing(17);
    c.expect(x19 && x19->taking_part[3], "lane 3 takes part " + std::to_string(x19 ? x19->taking_part.count() : 999) +
                                             " locked " + std::to_string(b.m.lane(3).locked));
    c.eq(b.m.crossing(17)->cal.towers[0][3].em, 0x30, "tower");
    b.wr(0x0020, ~(1u << 3));
    uint64_t wc = b.t - 1;
    b.run(40);
    uint64_t first = 0;
    for (auto& x : b.m.crossings())
      if (x.tag.start + 14 >= wc + 2 && x.tag.start + 14 < wc + 12) first = x.tag.index;
    const CrossingResult* x = b.m.crossing(first);
    c.expect(x && !x->taking_part[3] && x->taking_part[4], "disabled at the first word-0 read two cycles on");
    c.expect(x && x->cal.towers[0][3].em == 0, "zero towers");
    const CrossingResult* y = b.m.crossing(first - 1);
    c.expect(y && y->taking_part[3], "crossing before still reads the lane");
    c.expect(b.m.lane(3).locked, "still locked");
  });

  run("masked_towers_leave_jet_occupancy", [](Check& c) {
    calc::CodeGrid em{}, had{};
    calc::CalConfig cfg;
    cfg.em_gain.fill(64);
    cfg.had_gain.fill(64);
    for (int col = 0; col < 64; ++col) em[1][col] = 10;  // all of ring 1 occupied
    for (int col = 0; col < 40; ++col) cfg.hot[1][col] = true;
    em[0][20] = 63;
    auto r = calc::calorimeter(em, had, cfg);
    c.eq(r.occ[1], 24, "occupancy of ring 1");
    calc::JetConfig jc;
    jc.density[2] = 16;  // O = 24 + 1 is bin 0, with the 40 masked towers it would be bin 2
    auto jr = calc::jets(r.towers, r.occ, jc);
    c.expect(jr[0][4].valid && jr[0][4].phi == 9, "jet at (0,9)");
    c.eq(jr[0][4].et, 63, "no pile-up subtracted");
  });

  run("lock_on_previous_crossing_frame", [&](Check& c) {
    Bench b;
    b.skew[9] = 11;
    // lane 9 stays quiet until crossing 20, so its first start flag is word 0 of frame 20 at phase 1 of crossing 21
    b.silent = [](int l, uint64_t n) { return l == 9 && n < 20; };
    bring_up(b, 1, false);
    b.run_to(b.t0 + 10 * 21 + 1 + 11);
    const LaneState& s = b.m.lane(9);
    c.expect(s.locked, "locked at t + 11");
    c.eq(s.skew, 11, "skew p + 10");
    c.eq(s.part_from, 21u, "takes part from crossing X + 1");
    b.run(40);
    const CrossingResult* x = b.m.crossing(21);
    c.expect(x && x->taking_part[9], "takes part in crossing 21");
    const CrossingResult* y = b.m.crossing(20);
    c.expect(y && !y->taking_part[9], "not in crossing 20");
    c.expect(x && !x->lane_err[9], "no frame error");
  });

  run("twin_markers_lock", [&](Check& c) {
    Bench b;
    b.skew[20] = 1;
    b.skew[21] = 11;
    b.skew[22] = 1;
    // lane 22 is quiet up to its frame of crossing 4
    b.silent = [](int l, uint64_t n) { return l == 22 && n < 4; };
    bring_up(b, 3, false);
    b.markers.insert(4);
    auto t = [&b](uint64_t n) { return b.t0 + 10 * n; };

    // crossings 3 and 4 both numbered 0, the frame of 3 on lane 21 at t_4 + 1 fails
    b.run_to(t(5));
    const CrossingResult* x4 = b.m.crossing(4);
    c.expect(x4 && x4->tag.first && x4->tag.xnum == 0, "crossing 4 marker numbered 0");
    c.expect(b.m.lane(20).locked, "lane 20 locked on the frame of crossing 3");
    c.eq(b.m.lane(20).skew, 1, "lane 20 skew");
    c.eq(b.m.lane(20).part_from, 4u, "lane 20 takes part from crossing 4");
    for (int l : {21, 22}) {
      c.expect(!b.m.lane(l).locked, "lane " + std::to_string(l) + " not locked at t_5");
      c.eq(b.m.lane(l).bad_phases, 0, "lane " + std::to_string(l) + " phases unmarked");
    }

    // frame of 4 on lane 21 and of 5 on lane 22, both at t_5 + 1
    b.run_to(t(5) + 11);
    c.expect(!b.m.lane(21).locked && !b.m.lane(22).locked, "no lock before t_5 + 12");
    b.run_to(t(5) + 12);
    c.expect(b.m.lane(21).locked && b.m.lane(22).locked, "lanes 21 and 22 locked at t_5 + 12");
    c.eq(b.m.lane(21).skew, 11, "lane 21 skew");
    c.eq(b.m.lane(21).part_from, 5u, "lane 21 takes part from crossing 5");
    c.eq(b.m.lane(22).skew, 1, "lane 22 skew");
    c.eq(b.m.lane(22).part_from, 6u, "lane 22 takes part from crossing 6");

    b.run_to(t(12) + 30);
    const int first[3] = {4, 5, 6};
    for (int i = 0; i < 3; ++i) {
      int l = 20 + i;
      for (uint64_t n = 3; n <= 12; ++n) {
        const CrossingResult* x = b.m.crossing(n);
        std::string where = "lane " + std::to_string(l) + " crossing " + std::to_string(n);
        c.expect(x != nullptr, where + " decided");
        if (!x) continue;
        c.eq(x->taking_part[l], n >= uint64_t(first[i]), where + " taking part");
        c.expect(!x->lane_err[l], where + " frame error");
      }
      c.expect(!b.m.lane(l).masked && !b.m.lane(l).sticky, "lane " + std::to_string(l) + " masked");
    }
    c.eq(b.rd(0x0100 + 4 * 21).rdata, 0x10u | 11u, "LANE_STAT 21");
    c.eq(b.rd(0x0100 + 4 * 22).rdata, 0x10u | 1u, "LANE_STAT 22");
    c.eq(b.rd(0x0040).rdata, 0u, "LANE_ERR0");
  });

  run("all_phases_bad_clears_marks", [&](Check& c) {
    Bench b;
    // every word of lane 5 carries a start flag and no frame passes
    b.corrupt = [](int l, uint64_t, std::array<uint64_t, kRows>& f) {
      if (l == 5)
        for (auto& w : f) w |= 1ull << 32;
    };
    bring_up(b, 1, false);
    int peak = 0;
    bool cleared_after_peak = false;
    for (int i = 0; i < 300; ++i) {
      b.edge();
      int n = int(std::bitset<16>(b.m.lane(5).bad_phases).count());
      if (n == 9) peak = 9;
      if (peak == 9 && n == 0) cleared_after_peak = true;
      c.expect(n <= 9, "ten marks never stay");
      c.expect(!b.m.lane(5).locked && !b.m.lane(5).masked, "no lock, no mask");
    }
    c.expect(peak == 9 && cleared_after_peak, "marks cleared once all ten phases are bad");
  });

  run("lane_error_clear_meets_error", [&](Check& c) {
    Bench b;
    b.skew[7] = 5;
    std::set<uint64_t> bad = {30, 31};
    b.corrupt = [&bad](int l, uint64_t n, std::array<uint64_t, kRows>& f) {
      if (l == 7 && bad.count(n)) f[0] &= ~(1ull << 32);  // missing start
    };
    bring_up(b, 1, false);
    // the error of crossing 31 lands at t_31 + 14, the word-0 read of crossing 31
    uint64_t read31 = b.t0 + 10 * 31 + 14;
    b.run_to(read31 - 4);
    b.wr(0x0040, 1u << 7);  // completes at read31 - 3, so the clear acts at read31
    b.run_to(read31 + 30);
    const CrossingResult* x = b.m.crossing(31);
    c.expect(x && !x->taking_part[7], "crossing 31 masked by the error of crossing 30");
    c.expect(x && x->lane_err[7], "error of crossing 31");
    const CrossingResult* y = b.m.crossing(32);
    c.expect(y && !y->taking_part[7], "the error wins over the clear");
    c.expect(b.m.lane(7).sticky, "sticky stays");
  });

  run("swap_pending_status_open", [&](Check& c) {
    Bench b;
    bring_up(b, 2, true);
    uint64_t tm = b.t0 + 20;
    b.run_to(tm + 40);
    auto s = b.rd(0x0008);
    c.expect((s.mask >> 1 & 1) && (s.rdata >> 1 & 1), "pending before the window");
    b.run_to(tm + 100);
    s = b.rd(0x0008);
    c.expect(!(s.mask >> 1 & 1), "pending open inside the window");
    auto e = b.wr(0x1000, 5);
    c.expect(e.err_open, "shadow write error open inside the window");
    b.run_to(tm + 160);
    s = b.rd(0x0008);
    c.expect((s.mask >> 1 & 1) && !(s.rdata >> 1 & 1), "pending clear after the window");
    c.expect(!(s.mask >> 5 & 1), "derandomizer busy is open");
  });

  // pair conditions

  run("pair_tables", [](Check& c) {
    c.eq(calc::pair_cosh(0), 1024, "CH[0]");
    c.eq(calc::pair_cosh(127), 12272, "CH[127]");
    c.eq(calc::pair_cos(0), 1024, "CS[0]");
    c.eq(calc::pair_cos(64), 0, "CS[64]");
    c.eq(calc::pair_cos(128), -1024, "CS[128]");
    const double pi = std::acos(-1.0);
    for (int d = 0; d < 128; ++d) {
      double exact = 1024.0 * std::cosh(0.025 * d);
      c.expect(std::fabs(calc::pair_cosh(d) - exact) <= 0.5, "CH within 0.5 at " + std::to_string(d));
      for (int q = 0; q <= 128; ++q)
        c.expect(calc::pair_cosh(d) - calc::pair_cos(q) >= 0, "CH - CS never negative");
    }
    for (int q = 0; q <= 128; ++q) {
      double exact = 1024.0 * std::cos(2.0 * pi * q / 256.0);
      c.expect(std::fabs(calc::pair_cos(q) - exact) <= 0.5, "CS within 0.5 at " + std::to_string(q));
    }
  });

  run("pair_m2_against_double", [](Check& c) {
    const double pi = std::acos(-1.0);
    uint64_t state = 0x1234567887654321ull;
    auto next = [&state](uint32_t n) {
      state = state * 6364136223846793005ull + 1442695040888963407ull;
      return uint32_t((state >> 33) % n);
    };
    auto check = [&](uint32_t e1, uint32_t e2, int d, int q) {
      uint32_t m2 = calc::pair_m2(e1, e2, d, q);
      double exact = 2.0 * e1 * e2 * (std::cosh(0.025 * d) - std::cos(2.0 * pi * q / 256.0));
      double bound = double(e1) * e2 / 512.0 + 1.0;
      if (m2 == 0xFFFFFFFFu) {
        c.expect(exact + bound >= 4294967295.0, "saturated M2 below 2^32 - 1 at " + std::to_string(e1) + "," +
                                                     std::to_string(e2) + "," + std::to_string(d) + "," +
                                                     std::to_string(q));
        return;
      }
      if (std::fabs(double(m2) - exact) > bound)
        c.expect(false, "M2 " + std::to_string(m2) + " exact " + std::to_string(exact) + " at " + std::to_string(e1) +
                            "," + std::to_string(e2) + "," + std::to_string(d) + "," + std::to_string(q));
    };
    for (int i = 0; i < 200000; ++i) {
      uint32_t lim1 = i % 3 == 0 ? 4096 : (i % 3 == 1 ? 65536 : 512);
      uint32_t lim2 = i % 5 == 0 ? 65536 : 4096;
      check(next(lim1), next(lim2), int(next(128)), int(next(129)));
    }
    const uint32_t ets[] = {0, 1, 2, 511, 4095, 65535};
    for (uint32_t e1 : ets)
      for (uint32_t e2 : ets)
        for (int d : {0, 1, 63, 126, 127})
          for (int q : {0, 1, 64, 127, 128}) check(e1, e2, d, q);
    c.eq(calc::pair_m2(65535, 65535, 127, 128), 0xFFFFFFFFu, "saturates");
    c.eq(calc::pair_m2(100, 100, 0, 0), 0u, "zero separation");
    // 100 * 50 * (CH[8] - CS[0]) / 512 with CH[8] = round(1024 cosh 0.2) = round(1044.55) = 1045
    c.eq(calc::pair_m2(100, 50, 8, 0), 100 * 50 * 21 / 512, "small separation");
  });

  run("pair_conditions", [](Check& c) {
    auto put = [](calc::CondWord& w, int lo, int width, uint64_t v) {
      for (int b = 0; b < width; ++b)
        if ((v >> b) & 1) w[(lo + b) / 32] |= 1u << ((lo + b) % 32);
    };
    struct Leg {
      int list;
      uint32_t thr, eta_min, eta_max, sel;
    };
    auto pair = [&](Leg a, Leg b, int deta_min, int deta_max, int dphi_min, int dphi_max, int64_t m2_min,
                    int64_t m2_max) {
      calc::CondWord w{};
      put(w, 0, 3, 4);
      put(w, 3, 2, a.list);
      put(w, 5, 16, a.thr);
      put(w, 21, 7, a.eta_min);
      put(w, 28, 7, a.eta_max);
      put(w, 35, 8, a.sel);
      put(w, 47, 2, b.list);
      put(w, 56, 8, b.sel);
      put(w, 64, 16, b.thr);
      put(w, 80, 7, b.eta_min);
      put(w, 87, 7, b.eta_max);
      if (deta_min >= 0) {
        put(w, 49, 1, 1);
        put(w, 112, 7, deta_min);
        put(w, 119, 7, deta_max);
      }
      if (dphi_min >= 0) {
        put(w, 50, 1, 1);
        put(w, 96, 8, dphi_min);
        put(w, 104, 8, dphi_max);
      }
      if (m2_min >= 0) {
        put(w, 51, 1, 1);
        put(w, 128, 32, uint64_t(m2_min));
        put(w, 160, 32, uint64_t(m2_max));
      }
      return w;
    };
    calc::Lists l;
    // e/gamma at (ring, column): y = 4r + 2, p = 4c + 2
    l.eg[0] = {true, 5, 63, 100};
    l.cat[0] = 1;
    l.eg[1] = {true, 8, 0, 60};
    l.cat[1] = 0;
    l.eg[2] = {true, 10, 20, 40};
    l.cat[2] = 2;
    l.eg[4] = {true, 5, 1, 30};  // fifth entry, not among the leading four
    Leg eg_any{0, 0, 0, 127, 7};
    // the seam pair: deta 12, dphi 4
    c.expect(calc::condition(pair(eg_any, eg_any, 12, 12, 4, 4, -1, 0), l), "seam pair at exact windows");
    c.expect(!calc::condition(pair(eg_any, eg_any, 13, 20, 4, 4, -1, 0), l), "deta min + 1");
    c.expect(!calc::condition(pair(eg_any, eg_any, 0, 11, 4, 4, -1, 0), l), "deta max - 1");
    c.expect(!calc::condition(pair(eg_any, eg_any, 12, 12, 5, 9, -1, 0), l), "dphi min + 1");
    c.expect(!calc::condition(pair(eg_any, eg_any, 12, 12, 0, 3, -1, 0), l), "dphi max - 1");
    // entry 4 would pair with entry 0 at deta 0, dphi 8, but only entries 0 to 3 count
    c.expect(!calc::condition(pair(eg_any, eg_any, 0, 0, -1, 0, -1, 0), l), "fifth entry ignored");
    // either assignment: leg A needs cat 2 (entry 2), leg B ET >= 90 (entry 0)
    Leg cat2{0, 0, 0, 127, 4}, big{0, 90, 0, 127, 7};
    c.expect(calc::condition(pair(big, cat2, -1, 0, -1, 0, -1, 0), l), "legs swapped");
    c.expect(calc::condition(pair(cat2, big, -1, 0, -1, 0, -1, 0), l), "legs in order");
    c.expect(!calc::condition(pair(cat2, cat2, -1, 0, -1, 0, -1, 0), l), "one object never pairs with itself");
    Leg eta_cut{0, 0, 9, 19, 7};
    c.expect(calc::condition(pair(eta_cut, eg_any, -1, 0, -1, 0, -1, 0), l), "eta cut leaves entry 2");
    c.expect(!calc::condition(pair(eta_cut, eta_cut, -1, 0, -1, 0, -1, 0), l), "only entry 2 inside eta 9..19");
    // M2 window from the tables: entries 0 and 1, deta 12, dphi 4
    uint32_t m2 = calc::pair_m2(100, 60, 12, 4);
    c.expect(calc::condition(pair(big, Leg{0, 60, 0, 127, 1}, -1, 0, -1, 0, m2, m2), l), "M2 at min and max");
    c.expect(!calc::condition(pair(big, Leg{0, 60, 0, 127, 1}, -1, 0, -1, 0, m2 + 1, 0xFFFFFFFF), l), "M2 min + 1");
    c.expect(!calc::condition(pair(big, Leg{0, 60, 0, 127, 1}, -1, 0, -1, 0, 0, m2 - 1), l), "M2 max - 1");
    // invalid entries never pair, list 3 has no objects
    calc::Lists one;
    one.eg[0] = {true, 5, 3, 100};
    one.eg[1] = {false, 5, 3, 100};
    c.expect(!calc::condition(pair(eg_any, eg_any, -1, 0, -1, 0, -1, 0), one), "invalid entry");
    c.expect(!calc::condition(pair(Leg{3, 0, 0, 127, 0}, eg_any, -1, 0, -1, 0, -1, 0), l), "list 3");
    // e/gamma with a muon and a jet: different lists need not be distinct entries of one list
    one.mu[0].valid = true;
    one.mu[0].eta = 22;
    one.mu[0].phi = 14;
    one.mu[0].pt = 40;
    one.mu[0].quality = 3;
    one.jet[0] = {true, 2, 0, 200};
    Leg mu{2, 40, 0, 127, 3};
    c.expect(calc::condition(pair(eg_any, mu, 0, 0, 0, 0, -1, 0), one), "e/gamma and muon at one position");
    c.expect(!calc::condition(pair(eg_any, Leg{2, 41, 0, 127, 0}, -1, 0, -1, 0, -1, 0), one), "muon pT cut");
    c.expect(!calc::condition(pair(eg_any, Leg{2, 0, 0, 127, 4}, -1, 0, -1, 0, -1, 0), one), "muon quality cut");
    c.expect(!calc::condition(pair(eg_any, Leg{2, 0, 0, 127, 0x10}, -1, 0, -1, 0, -1, 0), one), "muon isolation");
    // jet (2, 0): y = 16, p = 8; e/gamma (5, 3): y = 22, p = 14
    c.expect(calc::condition(pair(Leg{1, 200, 2, 2, 0}, eg_any, 6, 6, 6, 6, -1, 0), one), "jet and e/gamma");
    // count conditions written as 64 bits keep their meaning
    c.expect(calc::condition(1ull | (0ull << 3) | (90ull << 5) | (127ull << 28) | (7ull << 35) | (1ull << 43), l),
             "count condition");
  });

  run("list_codes_and_tau_conditions", [](Check& c) {
    auto put = [](calc::CondWord& w, int lo, int width, uint64_t v) {
      for (int b = 0; b < width; ++b)
        if ((v >> b) & 1) w[(lo + b) / 32] |= 1u << ((lo + b) % 32);
    };
    auto count = [&](int list, int thr, int emin, int emax, int sel, int n) {
      calc::CondWord w{};
      put(w, 0, 3, 1);
      put(w, 3, 2, list & 3);
      put(w, 52, 1, list >> 2);
      put(w, 5, 16, thr);
      put(w, 21, 7, emin);
      put(w, 28, 7, emax);
      put(w, 35, 8, sel);
      put(w, 43, 4, n);
      return w;
    };
    auto pair = [&](int list_a, int list_b) {
      calc::CondWord w{};
      put(w, 0, 3, 4);
      put(w, 3, 2, list_a & 3);
      put(w, 52, 1, list_a >> 2);
      put(w, 28, 7, 127);
      put(w, 35, 8, list_a == 0 ? 0xF7 : 0xFF);
      put(w, 47, 2, list_b & 3);
      put(w, 53, 1, list_b >> 2);
      put(w, 87, 7, 127);
      put(w, 56, 8, list_b == 0 ? 0xF7 : 0xFF);
      return w;
    };

    calc::Lists l;
    l.tau[0] = {true, false, 3, 10, 60};
    l.tau[1] = {true, true, 9, 20, 30};
    l.eg[0] = {true, 4, 8, 50};
    l.eg[1] = {true, 6, 9, 45};
    l.jet[0] = {true, 2, 5, 80};
    l.jet[1] = {true, 7, 5, 70};
    l.mu[0].valid = true;
    l.mu[0].pt = 30;
    l.mu[1].valid = true;
    l.mu[1].pt = 20;
    l.mu[1].eta = 40;
    l.mu[0].quality = 15;
    l.mu[0].isolated = true;

    // tau count conditions: ET, row and isolation
    c.expect(calc::condition(count(4, 30, 0, 9, 0, 2), l), "two taus");
    c.expect(!calc::condition(count(4, 31, 0, 9, 0, 2), l), "tau ET cut");
    c.expect(calc::condition(count(4, 60, 0, 9, 0, 1), l), "tau ET at the threshold");
    c.expect(!calc::condition(count(4, 0, 0, 9, 1, 2), l), "one isolated tau");
    c.expect(calc::condition(count(4, 0, 0, 9, 1, 1), l), "isolated tau");
    c.expect(!calc::condition(count(4, 31, 0, 9, 1, 1), l), "isolated tau below the cut");
    c.expect(calc::condition(count(4, 0, 9, 9, 0, 1), l), "tau at row 9");
    c.expect(!calc::condition(count(4, 0, 4, 8, 0, 1), l), "no tau in rows 4 to 8");
    c.expect(calc::condition(count(4, 0, 3, 3, 0xFE, 1), l), "selection bits above bit 0 unused");
    c.expect(!calc::condition(count(4, 0, 0, 127, 0, 3), l), "two taus only");

    // bit 52 clear keeps the two-bit codes; set, codes 5 to 7 have no objects
    c.expect(calc::condition(count(0, 45, 0, 19, 1, 2), l), "code 0 e/gamma");
    c.expect(calc::condition(count(1, 70, 0, 9, 0, 2), l), "code 1 jets");
    c.expect(calc::condition(count(2, 20, 0, 127, 0, 2), l), "code 2 muons");
    for (int code : {3, 5, 6, 7}) {
      c.expect(!calc::condition(count(code, 0, 0, 127, 0xFF, 1), l), "code " + std::to_string(code) + " empty");
      c.expect(calc::condition(count(code, 0, 0, 127, 0xFF, 0), l), "code " + std::to_string(code) + " count 0");
    }
    calc::CondWord b53 = count(0, 45, 0, 19, 1, 2);
    put(b53, 53, 1, 1);
    c.expect(calc::condition(b53, l), "bit 53 ignored by a count condition");

    // sum bit index from bits 7:3 only
    calc::Lists sums;
    sums.sum_bits = 1u << 5;
    calc::CondWord sb{};
    put(sb, 0, 3, 2);
    put(sb, 3, 5, 5);
    c.expect(calc::condition(sb, sums), "sum bit 5");
    put(sb, 52, 1, 1);
    c.expect(calc::condition(sb, sums), "sum bit 5 with bit 52 set");
    sums.sum_bits = 1u << 17;
    calc::CondWord sb17{};
    put(sb17, 0, 3, 2);
    put(sb17, 3, 5, 17);
    put(sb17, 52, 2, 3);
    c.expect(calc::condition(sb17, sums), "sum bit 17 with bits 52 and 53 set");
    sums.sum_bits = 0xFFFFFFFFu & ~(1u << 17);
    c.expect(!calc::condition(sb17, sums), "only bit 17 is read");

    // pairs: taus form none, codes 5 to 7 have no objects
    c.expect(calc::condition(pair(0, 0), l), "e/gamma pair");
    c.expect(calc::condition(pair(0, 1), l), "e/gamma and jet");
    c.expect(calc::condition(pair(1, 2), l), "jet and muon");
    c.expect(!calc::condition(pair(4, 0), l), "list A tau");
    c.expect(!calc::condition(pair(0, 4), l), "list B tau");
    c.expect(!calc::condition(pair(4, 4), l), "tau pair");
    c.expect(!calc::condition(pair(4, 1), l), "tau and jet");
    for (int code : {5, 6, 7}) {
      c.expect(!calc::condition(pair(code, 0), l), "list A code " + std::to_string(code));
      c.expect(!calc::condition(pair(0, code), l), "list B code " + std::to_string(code));
    }
  });

  run("tau_conditions_through_the_table", [](Check& c) {
    Bank b;
    b.reset();
    // condition 3 counts one isolated tau, condition 4 pairs a tau with an e/gamma
    b.gdl_cond[8 * 3 + 0] = 1u | (0u << 3) | (127u << 28);
    b.gdl_cond[8 * 3 + 1] = 0x7u | (1u << 3) | (1u << 11) | (1u << 20);
    b.gdl_cond[8 * 4 + 0] = 4u | (127u << 28);
    b.gdl_cond[8 * 4 + 1] = 0x7u | (0xFFu << 3) | (1u << 21) | (0xFFu << 24);
    b.gdl_cond[8 * 4 + 2] = 127u << 23;
    auto table = b.conds();
    calc::Lists l;
    l.tau[0] = {true, true, 0, 0, 20};
    l.eg[0] = {true, 0, 0, 20};
    l.eg[1] = {true, 1, 5, 20};
    auto cond = calc::conditions(table, l);
    c.expect(cond[3], "isolated tau count from the table");
    c.expect(!cond[4], "tau pair from the table is false");
    l.tau[0].iso = false;
    c.expect(!calc::conditions(table, l)[3], "isolation required");
    table[4][1] &= ~(1u << 21);
    c.expect(!calc::conditions(table, l)[4], "selection bit 3 needs track isolation");
    l.trk_iso[0] = l.trk_iso[1] = true;
    c.expect(calc::conditions(table, l)[4], "bit 53 clear names e/gamma");
  });

  // boosted trees

  run("bdt_feature_indices", [](Check& c) {
    calc::Lists l;
    l.eg[0] = {true, 7, 63, 4095};
    l.eg[1] = {false, 3, 5, 100};  // invalid, reads 0
    l.eg[2] = {true, 19, 10, 300};
    l.eg[4] = {true, 1, 1, 900};   // beyond the leading four
    l.cat[0] = 2;
    l.jet[0] = {true, 9, 31, 65535};
    l.mu[1] = {true, 5, true, 255, 127, 511};
    l.tau[3] = {true, true, 9, 31, 16383};
    calc::Features want{};
    want[0] = 4095;
    want[1] = 7;
    want[2] = 63;
    want[6] = 300;
    want[7] = 19;
    want[8] = 10;
    want[12] = 65535;
    want[13] = 9;
    want[14] = 31;
    want[27] = 511;
    want[28] = 127;
    want[29] = 255;
    want[45] = 16383;
    want[46] = 9;
    want[47] = 31;
    auto x = calc::bdt_features(l);
    for (int f = 0; f < kFeatures; ++f) c.eq(x[f], want[f], "feature " + std::to_string(f));
  });

  // tree 0 as given, every other tree at threshold 0 with zero leaves
  auto forest_of = [](const calc::Tree& t0) {
    calc::Forest f{};
    f[0] = t0;
    return f;
  };

  run("bdt_one_node_at_threshold", [&](Check& c) {
    calc::Tree t;
    t.node[0] = {6, 300};
    t.leaf[7] = -3;
    t.leaf[15] = 5;
    calc::Lists l;
    for (int et : {299, 300, 301}) {
      l.eg[2] = {true, 0, 0, uint16_t(et)};
      auto x = calc::bdt_features(l);
      int want = et >= 300 ? 15 : 7;
      c.eq(calc::bdt_leaf(t, x), want, "leaf at ET " + std::to_string(et));
      c.eq(calc::bdt_score(forest_of(t), x), et >= 300 ? 5 : -3, "score at ET " + std::to_string(et));
    }
  });

  run("bdt_invalid_entry_and_high_indices", [&](Check& c) {
    calc::Tree t;
    t.node[0] = {3, 1};  // ET of e/gamma entry 1
    calc::Lists l;
    l.eg[1] = {false, 4, 4, 500};
    c.eq(calc::bdt_leaf(t, calc::bdt_features(l)), 7, "invalid entry reads 0");
    l.eg[1].valid = true;
    c.eq(calc::bdt_leaf(t, calc::bdt_features(l)), 15, "valid entry");

    // every quantity at its largest, and indices 48 to 63 still read 0
    for (int e = 0; e < 4; ++e) {
      l.eg[e] = {true, 19, 63, 4095};
      l.jet[e] = {true, 9, 31, 65535};
      l.mu[e] = {true, 15, true, 255, 127, 511};
      l.tau[e] = {true, true, 9, 31, 16383};
    }
    auto x = calc::bdt_features(l);
    for (int f : {48, 55, 63}) {
      t.node[0] = {uint8_t(f), 1};
      c.eq(calc::bdt_leaf(t, x), 7, "index " + std::to_string(f) + " above threshold 0 takes d = 0");
      t.node[0] = {uint8_t(f), 0};
      c.eq(calc::bdt_leaf(t, x), 15, "index " + std::to_string(f) + " at threshold 0 takes d = 1");
    }
    t.node[0] = {63, 65535};
    c.eq(calc::bdt_leaf(t, x), 7, "index 63 at threshold 65535");
    t.node[0] = {12, 65535};
    c.eq(calc::bdt_leaf(t, x), 15, "jet ET 65535 at threshold 65535");
  });

  run("bdt_depths_0_to_4", [&](Check& c) {
    calc::Lists l;
    auto leaf = [&](const calc::Tree& t) { return calc::bdt_leaf(t, calc::bdt_features(l)); };

    // depth 0: a constant in leaf 15
    calc::Tree d0;
    d0.leaf[15] = 100;
    l.eg[0] = {true, 3, 3, 1000};
    c.eq(leaf(d0), 15, "depth 0");
    c.eq(calc::bdt_score(forest_of(d0), calc::bdt_features(l)), 100, "depth 0 score");

    // depth 1 on e/gamma ET 50: leaves 7 and 15
    calc::Tree d1;
    d1.node[0] = {0, 50};
    l.eg[0].et = 49;
    c.eq(leaf(d1), 7, "depth 1, d0 = 0");
    l.eg[0].et = 50;
    c.eq(leaf(d1), 15, "depth 1, d0 = 1");

    // depth 2: node 1 on jet ET 100, node 2 on muon pT 20; leaves 3, 7, 11 and 15
    calc::Tree d2 = d1;
    d2.node[1] = {12, 100};
    d2.node[2] = {24, 20};
    l = calc::Lists{};
    l.eg[0] = {true, 0, 0, 10};
    l.jet[0] = {true, 0, 0, 99};
    c.eq(leaf(d2), 3, "depth 2, 0 0");
    l.jet[0].et = 100;
    c.eq(leaf(d2), 7, "depth 2, 0 1");
    l.eg[0].et = 60;
    l.mu[0] = {true, 0, false, 0, 0, 19};
    c.eq(leaf(d2), 11, "depth 2, 1 0");
    l.mu[0].pt = 20;
    c.eq(leaf(d2), 15, "depth 2, 1 1");

    // depth 3: level 2 on tau ET, e/gamma ring, jet eta and muon eta; leaves 2k' + 1
    calc::Tree d3 = d2;
    d3.node[3] = {36, 30};
    d3.node[4] = {1, 10};
    d3.node[5] = {13, 5};
    d3.node[6] = {25, 64};
    l = calc::Lists{};
    l.eg[0] = {true, 0, 0, 10};
    l.jet[0] = {true, 0, 0, 50};
    l.tau[0] = {true, false, 0, 0, 30};
    c.eq(leaf(d3), 3, "depth 3, 0 0 1");
    l.tau[0].et = 29;
    c.eq(leaf(d3), 1, "depth 3, 0 0 0");
    l.jet[0].et = 100;
    l.eg[0].eta = 10;
    c.eq(leaf(d3), 7, "depth 3, 0 1 1");
    l.eg[0] = {true, 0, 0, 60};
    l.mu[0] = {true, 0, false, 0, 63, 25};
    c.eq(leaf(d3), 13, "depth 3, 1 1 0");
    l.mu[0].eta = 64;
    c.eq(leaf(d3), 15, "depth 3, 1 1 1");
    l.mu[0].pt = 19;
    l.jet[0].eta = 5;
    c.eq(leaf(d3), 11, "depth 3, 1 0 1");
    l.jet[0].eta = 4;
    c.eq(leaf(d3), 9, "depth 3, 1 0 0");

    // depth 4: a search on e/gamma ET, leaf k holding ET 100k to 100k + 99 and leaf 15 from 1500 up
    calc::Tree d4;
    const int thr[kTreeNodes] = {800, 400, 1200, 200, 600, 1000, 1400, 100, 300, 500, 700, 900, 1100, 1300, 1500};
    for (int n = 0; n < kTreeNodes; ++n) d4.node[n] = {0, uint16_t(thr[n])};
    l = calc::Lists{};
    for (int k = 0; k < kTreeLeaves; ++k) {
      for (int et : {100 * k, 100 * k + 50, 100 * k + 99}) {
        l.eg[0] = {true, 0, 0, uint16_t(et)};
        c.eq(leaf(d4), k, "depth 4 at ET " + std::to_string(et));
      }
    }
    l.eg[0].et = 4095;
    c.eq(leaf(d4), 15, "depth 4 at ET 4095");
  });

  run("bdt_score_extremes", [](Check& c) {
    calc::Features x{};
    calc::Forest f{};
    for (auto& t : f) t.leaf[15] = -2048;
    c.eq(calc::bdt_score(f, x), -32768, "sixteen leaves of -2048");
    for (auto& t : f) t.leaf[15] = 2047;
    c.eq(calc::bdt_score(f, x), 32752, "sixteen leaves of 2047");
    for (int t = 0; t < kTrees; ++t) f[t].leaf[15] = int16_t(t - 8);
    c.eq(calc::bdt_score(f, x), -8, "sum of -8 to 7");
    auto k = calc::bdt_leaves(f, x);
    for (int t = 0; t < kTrees; ++t) c.eq(k[t], 15, "cleared nodes reach leaf 15");

    // leaf words decode as 12-bit two's complement
    Bank b;
    b.reset();
    for (int t = 0; t < kTrees; ++t) b.bdt_leaf[16 * t + 15] = 0x800;
    c.eq(calc::bdt_score(b.forest(), x), -32768, "words 0x800");
    for (int t = 0; t < kTrees; ++t) b.bdt_leaf[16 * t + 15] = 0x7FF;
    c.eq(calc::bdt_score(b.forest(), x), 32752, "words 0x7FF");
    b.bdt_leaf[15] = 0xFFB;
    c.eq(b.forest()[0].leaf[15], -5, "word 0xFFB");
    b.bdt_node[16 * 2 + 5] = (45u << 16) | 0xBEEF;
    c.expect(b.forest()[2].node[5].feature == 45 && b.forest()[2].node[5].thr == 0xBEEF, "node word fields");
    b.reset();
    c.eq(calc::bdt_score(b.forest(), x), 0, "score after reset");
  });

  run("bdt_score_condition", [](Check& c) {
    // -300 is 0xFED4 in bits [20:5]; the list, count and bit 52 fields must not matter
    uint64_t word = 5 | (0xFED4ull << 5) | (3ull << 3) | (15ull << 43) | (1ull << 52) | (127ull << 28);
    calc::Lists l;
    l.score = -301;
    c.expect(!calc::condition(word, l), "score one below the threshold");
    l.score = -300;
    c.expect(calc::condition(word, l), "score at the threshold");
    l.score = -299;
    c.expect(calc::condition(word, l), "score one above the threshold");
    uint64_t lowest = 5 | (0x8000ull << 5);
    l.score = -32768;
    c.expect(calc::condition(lowest, l), "threshold -32768");
    uint64_t highest = 5 | (0x7FFFull << 5);
    l.score = 32752;
    c.expect(!calc::condition(highest, l), "threshold 32767 is never met");
    uint64_t hundred = 5 | (100ull << 5);
    l.score = 99;
    c.expect(!calc::condition(hundred, l), "positive threshold, one below");
    l.score = 100;
    c.expect(calc::condition(hundred, l), "positive threshold, equal");
    c.expect(!calc::condition(6 | (0x8000ull << 5), l) && !calc::condition(7 | (0x8000ull << 5), l),
             "types 6 and 7 stay false");
  });

  run("bdt_tables_apb", [](Check& c) {
    Bench b;
    b.reset();
    b.run(40);
    c.expect(!b.rd(0x7400).err && b.rd(0x7400).rdata == 0, "node cleared");
    c.expect(!b.rd(0x7BFC).err && b.rd(0x7BFC).rdata == 0, "last leaf cleared");
    // tree 2, node 15 is reserved and node 14 holds [21:0]
    c.expect(!b.wr(0x74BC, 0xFFFFFFFF).err, "reserved node word takes the write");
    c.eq(b.rd(0x74BC).rdata, 0u, "reserved node word reads 0");
    c.expect(!b.wr(0x74B8, 0xFFFFFFFF).err, "node word write");
    c.eq(b.rd(0x74B8).rdata, 0x3FFFFFu, "node word fields");
    c.expect(!b.rd(0x77FC).err && b.rd(0x77FC).rdata == 0, "tree 15 node 15 mapped, reads 0");
    // tree 3, leaf 4
    c.expect(!b.wr(0x78D0, 0xFFFFFFFB).err, "leaf write");
    c.eq(b.rd(0x78D0).rdata, 0xFFBu, "leaf -5 reads back in [11:0]");
    b.wr(0x78D4, 0x800);
    c.eq(b.rd(0x78D4).rdata, 0x800u, "leaf -2048");
    c.eq(b.m.bank(1).forest()[3].leaf[4], -5, "shadow bank leaf");
    c.eq(b.m.bank(0).forest()[3].leaf[4], 0, "active bank untouched");
    c.eq(bdt_node_addr(2, 15), 0x74BCu, "node address");
    c.eq(bdt_leaf_addr(3, 4), 0x78D0u, "leaf address");
    c.expect(b.wr(0x7400, 0x10, 0x7).err, "node write with partial strobes");
    c.expect(b.wr(0x7800, 0x10, 0xE).err, "leaf write with partial strobes");
    c.eq(b.rd(0x7400).rdata, 0u, "partial strobes leave the node");
    c.eq(b.rd(0x7800).rdata, 0u, "partial strobes leave the leaf");
    for (uint32_t a : {0x7C00u, 0x7E00u, 0x7FFCu}) {
      c.expect(b.rd(a).err, "read past BDT_LEAF " + std::to_string(a));
      c.expect(b.wr(a, 1).err, "write past BDT_LEAF " + std::to_string(a));
    }
    c.expect(b.wr(0x3400, 1).err && b.rd(0x3400).err, "no bank window for the trees");
  });

  run("bdt_score_through_the_pins_and_swap", [&](Check& c) {
    Bench b;
    b.drain_cycles = 1;
    // e/gamma at ring 6, column 20 with ET 60 in even crossings and 59 in odd ones
    b.payload = [](int l, uint64_t n, int k) -> uint32_t { return l == 20 && k == 3 ? (n % 2 ? 59u : 60u) : 0u; };
    b.reset();
    b.run(40);
    b.wr(0x6000, 5 | (0x8000u << 5));  // score at least -32768
    b.wr(0x7008, 1u << 31);
    b.wr(0x700C, 256);
    b.wr(0x1180, 1);
    // tree 0 splits at ET 60 into leaf 7 (9) and leaf 15 (-5), tree 15 is the constant -2048
    b.wr(0x7400, 60);
    b.wr(0x781C, 9);
    b.wr(0x783C, 0xFFB);
    b.wr(0x7BFC, 0x800);
    b.wr(0x0004, 1);
    b.start();
    b.markers.insert(1);
    uint64_t tm = b.t0 + 10;
    b.run_to(tm + 50);
    c.expect(b.wr(0x7800, 1).err && b.rd(0x7400).err, "tree tables blocked while the swap is pending");
    b.run_to(tm + 160);
    c.expect(!b.m.swap_pending(), "first copy done");
    c.eq(b.rd(0x7400).rdata, 60u, "node copied");
    c.eq(b.rd(0x781C).rdata, 9u, "leaf 7 copied");
    c.eq(b.rd(0x783C).rdata, 0xFFBu, "leaf 15 copied");
    c.eq(b.rd(0x7BFC).rdata, 0x800u, "tree 15 copied");
    c.eq(b.rd(0x7800).rdata, 0u, "write while pending dropped");

    // bank A now gives leaf 15 of tree 0 the value 100
    b.wr(0x783C, 100);
    b.wr(0x0004, 1);
    uint64_t m2 = (b.t - b.t0) / 10 + 2;
    m2 += m2 % 2;
    b.markers.insert(m2);
    b.run_to(b.t0 + 10 * (m2 + 12) + 100);

    const CrossingResult* x0 = b.m.crossing(0);
    c.expect(x0 && x0->tag.bank == 0 && x0->lists.score == 0, "crossing 0 on cleared bank A scores 0");
    const CrossingResult* x1 = b.m.crossing(1);
    c.expect(x1 && x1->tag.bank == 1 && !x1->tag.trig_en && x1->lists.score == -2039,
             "marker crossing scores with trigger-enable low");
    // bank B: 60 gives -5 - 2048, 59 gives 9 - 2048; bank A: 60 gives 100 - 2048
    size_t r = 0;
    int seen_b = 0, seen_a = 0;
    for (auto& d : b.m.decisions) {
      const CrossingResult* x = b.m.crossing(d.crossing);
      if (!d.trig_en || !x) {
        r += d.accept;
        continue;
      }
      c.expect(x->taking_part[20], "lane 20 takes part in " + std::to_string(d.crossing));
      bool even = d.crossing % 2 == 0;
      int bank = d.crossing >= m2 ? 0 : 1;
      c.eq(x->tag.bank, bank, "bank of " + std::to_string(d.crossing));
      int want = bank == 1 ? (even ? -2053 : -2039) : (even ? -1948 : -2039);
      c.eq(x->lists.score, want, "score of " + std::to_string(d.crossing));
      c.eq(x->leaves[0], even ? 15 : 7, "leaf of tree 0 in " + std::to_string(d.crossing));
      c.eq(x->leaves[15], 15, "leaf of tree 15 in " + std::to_string(d.crossing));
      c.expect(d.accept, "accept " + std::to_string(d.crossing));
      if (!d.accept || r >= b.m.records.size()) continue;
      const Record& rec = b.m.records[r++];
      uint64_t beat = bank == 1 ? (even ? 0xF7FBu : 0xF809u) : (even ? 0xF864u : 0xF809u);
      c.eq(rec.beat[28], beat, "beat 28 of " + std::to_string(d.crossing));
      (bank ? seen_b : seen_a)++;
    }
    c.expect(seen_b >= 6 && seen_a >= 6, "records from both banks");
  });

  // rate counters and clear boundaries

  auto always = [](Bench& b, uint32_t prescale, uint64_t mask) {
    b.drain_cycles = 1;
    b.reset();
    b.run(40);
    b.wr(0x6000, 3);
    for (int a = 0; a < 3; ++a) {
      b.wr(0x7000 + 16 * a, 0);
      b.wr(0x7000 + 16 * a + 8, 1u << 31);
      b.wr(0x7000 + 16 * a + 12, a == 1 ? prescale : 256);
    }
    b.wr(0x1180, uint32_t(mask));
    b.wr(0x0004, 1);
    b.start();
    b.markers.insert(1);
  };

  run("rate_counters_read_setup", [&](Check& c) {
    Bench b;
    always(b, 640, 1);
    b.run_to(b.t0 + 10 * 60);
    auto count = [&](int a, uint64_t setup) {
      uint32_t n = 0;
      for (auto& d : b.m.decisions)
        if (d.cycle < setup) n += uint32_t((d.algo_pre >> a) & 1);
      return n;
    };
    uint32_t pre = count(0, ~0ull);
    c.expect(pre > 30, "counted crossings");
    // a read set up at every phase around an L1A
    bool ok = true;
    for (int i = 0; i < 12; ++i) {
      uint64_t setup = b.t - 1;
      auto r = b.m.apb_read(0x8000 + 8 * 2, setup);
      if (r.err || r.rdata != count(2, setup)) ok = false;
      b.edge();
    }
    c.expect(ok, "RATE_PRE[2] over the L1As before the setup phase");
    // algorithm 1 is masked and prescaled by 2.5, and still counted
    uint32_t pre1 = b.m.rate(2, b.t - 1), post1 = b.m.rate(3, b.t - 1);
    c.eq(post1, uint64_t(pre1) * 256 / 640, "RATE_POST[1] of a masked algorithm");
    c.expect(pre1 > 30, "RATE_PRE[1] counts a masked algorithm");
    uint32_t enabled = 0;
    for (auto& d : b.m.decisions) enabled += d.trig_en && d.cycle < b.t - 1;
    c.eq(b.m.rate(0, b.t - 1), enabled, "RATE_PRE[0] counts the enabled crossings only");
    // readable while a swap is pending
    b.wr(0x0004, 1);
    c.expect(b.m.swap_pending() && !b.rd(0x8000).err, "read while a swap is pending");
    c.expect(b.rd(0x4000).err, "table read while a swap is pending");
  });

  run("cnt_clear_boundary", [&](Check& c) {
    for (int phase = 0; phase < 10; ++phase) {
      Bench b;
      always(b, 256, 1);
      b.run_to(b.t0 + 10 * 40 + phase);
      auto w = b.wr(0x0004, 4);
      uint64_t done = b.m.cycle();
      c.expect(!w.err, "CNT_CLEAR");
      b.run(300);
      uint32_t accepts_after = 0, first_after = 0, n = 0;
      bool first_seen = false;
      for (auto& d : b.m.decisions) {
        if (!d.accept) continue;
        if (d.cycle >= done + 2) {
          if (!first_seen) first_after = n;
          first_seen = true;
          ++accepts_after;
        }
        ++n;
      }
      c.expect(first_seen && first_after < b.m.records.size(), "accepts after the clear");
      if (!first_seen || first_after >= b.m.records.size()) return;
      c.eq(b.m.records[first_after].beat[0] >> 32, 0, "event number 0 at the first L1A in c + 2 or later");
      c.expect(first_after > 20 && (b.m.records[first_after - 1].beat[0] >> 32) == first_after - 1,
               "earlier accepts keep their numbers");
      uint32_t pre_after = 0;
      for (auto& d : b.m.decisions) pre_after += d.cycle >= done + 2 && d.cycle < b.t - 1 && (d.algo_pre & 1);
      c.eq(b.m.rate(0, b.t - 1), pre_after, "RATE_PRE[0] from c + 2 at phase " + std::to_string(phase));
      auto r = b.rd(0x0018);
      c.eq(r.rdata & r.mask, accepts_after & r.mask, "EVENT_CNT from c + 2");
    }
  });

  run("ps_clear_boundary", [&](Check& c) {
    for (int phase = 0; phase < 10; ++phase) {
      Bench b;
      always(b, 1000, 3);
      b.run_to(b.t0 + 10 * 40 + phase);
      b.wr(0x0004, 2);
      uint64_t done = b.m.cycle();
      b.run(400);
      // independent prescaler of algorithm 1, cleared before the first L1A in c + 14 or later
      uint32_t acc = 0;
      bool cleared = false, ok = true;
      for (auto& d : b.m.decisions) {
        if (!cleared && d.cycle >= done + 14) {
          acc = 0;
          cleared = true;
        }
        if (!(d.algo_pre & 2)) continue;
        acc += 256;
        bool pass = acc >= 1000;
        if (pass) acc -= 1000;
        if (pass != bool(d.algo_post & 2)) ok = false;
      }
      c.expect(cleared && ok, "prescaler restarts at the first L1A in c + 14 or later, phase " + std::to_string(phase));
    }
  });


  run("spy_reset_and_clear", [](Check& c) {
    Bench b;
    b.reset();
    b.run(1);
    // first active cycle is 5; a read set up there sees the clear running
    ApbResp r = b.rd(kSpyStatus);
    c.eq(r.rdata & r.mask, 0x10u, "SPY_STATUS clearing in the first active cycle");
    c.expect((r.mask & 0x1F) == 0x1F, "clearing fixed in the first active cycle");
    ApbResp w = b.wr(kSpyCtrl, kSpyArm);
    c.expect(w.err && !w.err_open, "ARM while the clear surely runs");
    c.eq(b.rd(kSpyCount).rdata, 12u, "SPY_COUNT reset");
    c.eq(b.rd(kSpyStart).rdata, 0u, "SPY_START reset");
    c.eq(b.rd(kSpyRow).rdata, 0u, "SPY_ROW reset");
    c.eq(b.rd(kSpyMode0 + 8).rdata, 0u, "SPY_MODE2 reset");
    c.eq(b.rd(kSpyCtrl).rdata, 0u, "SPY_CTRL reads 0");
    c.eq(b.m.spy_access_bound(10), kSpyAccessBound, "window bound during the clear");
    b.run_to(60);
    r = b.rd(kSpyStatus);
    c.expect(!(r.mask & 0x10), "clearing open inside the clear window");
    w = b.wr(kSpyCtrl, kSpyArm);
    c.expect(w.err && w.err_open, "ARM open inside the clear window");
    b.run_to(5 + 131);
    r = b.rd(kSpyStatus);
    c.expect(!(r.mask & 0x10) && r.rdata == 0x10, "clearing still open in cycle 136");
    r = b.rd(kSpyStatus);
    c.expect(r.mask == 0xFFFFFFFFu && r.rdata == 0, "clear done from cycle 137");
    c.eq(b.m.spy_access_bound(140), kSpyAccessCycles, "window bound after the clear");
    // every word reads 0 after the clear
    bool zero = true;
    for (int row : {0, 77, 127}) {
      b.wr(kSpyRow, uint32_t(row));
      for (int l : {0, 40, 75}) zero = zero && b.rd(spy_word_addr(l)).rdata == 0 && b.rd(spy_side_addr(l)).rdata == 0;
    }
    for (int i : {0, 11})
      for (int j = 0; j < 4; ++j) zero = zero && b.rd(spy_part_addr(i, j)).rdata == 0;
    c.expect(zero, "buffer cleared");
  });

  run("spy_clear_seen_early", [](Check& c) {
    Bench b;
    b.reset();
    b.run(2);
    // a window access completing in cycle 29 shows the clear done in that cycle
    b.run_to(28);
    ApbResp r = b.rd(spy_word_addr(0));
    c.expect(!r.err, "window read after the clear was shown done");
    c.eq(b.m.spy_clear_done_latest(), 28, "clear running at the latest in cycle 28");
    ApbResp w = b.wr(kSpyCtrl, kSpyArm);
    c.expect(!w.err, "ARM once the clear is shown done");
  });

  run("spy_arm_marker_c_plus_2", [](Check& c) {
    Bench b;
    spy_setup(b, {20, 40});
    c.expect(!b.wr(kSpyCount, 1).err, "SPY_COUNT 1");
    // ARM completes in 203 = t_20 - 2, so the marker of crossing 20 begins the run's orbit
    c.expect(!spy_arm(b, xing_start(20) - 2).err, "ARM accepted");
    c.eq(b.m.cycle(), 203, "ARM completion cycle");
    c.eq(b.rd(kSpyStatus).rdata, 0u, "idle as of the completion cycle");
    c.eq(b.rd(kSpyStatus).rdata, 1u, "armed from c + 1");
    ApbResp r = spy_status(b, boundary(20) - 1);
    c.eq(r.rdata, 1u, "armed before the boundary of crossing 20");
    r = b.rd(kSpyStatus);
    c.eq(r.rdata & r.mask & 0xFF, spy_status_word(2, true, false, 0), "running with ORBIT at 219");
    c.eq((r.rdata & r.mask) >> 8, 1u & (r.mask >> 8), "one crossing taken");
    r = spy_status(b, boundary(21));
    c.eq(r.rdata, spy_status_word(3, true, false, 1), "done at the boundary of crossing 21");
    c.eq(r.mask, 0xFFFFFFFFu, "count fixed after the last row");
    c.eq(b.m.spy_run().size(), 1, "one crossing");
    c.eq(b.m.spy_run().empty() ? 0 : b.m.spy_run()[0], 20, "start number 0 takes the marker crossing");
    c.eq(b.m.spy_orbit_crossing(), 20, "orbit crossing");
  });

  run("spy_arm_marker_c_plus_1", [](Check& c) {
    Bench b;
    spy_setup(b, {20, 40});
    c.expect(!b.wr(kSpyCount, 1).err, "SPY_COUNT 1");
    // ARM completes in 204 = t_20 - 1, so the marker of crossing 20 is too early and 40 begins the orbit
    c.expect(!spy_arm(b, xing_start(20) - 1).err, "ARM accepted");
    ApbResp r = spy_status(b, boundary(20) + 1);
    c.eq(r.rdata, 1u, "still armed without ORBIT after crossing 20");
    r = spy_status(b, boundary(40) - 1);
    c.eq(r.rdata, 1u, "armed up to the boundary of crossing 40");
    r = b.rd(kSpyStatus);
    c.eq(r.rdata & 0xFF, spy_status_word(2, true, false, 0), "running from 419");
    b.run_to(boundary(42));
    c.eq(b.m.spy_run().size(), 1, "one crossing");
    c.eq(b.m.spy_run().empty() ? 0 : b.m.spy_run()[0], 40, "run at the marker of crossing 40");
  });

  run("spy_start_number", [](Check& c) {
    Bench b;
    spy_setup(b, {20, 40});
    b.run_to(150);
    c.expect(!b.wr(kSpyStart, 3).err && !b.wr(kSpyCount, 2).err, "start 3, count 2");
    c.expect(!b.wr(kSpyCtrl, kSpyArm).err, "ARM");
    ApbResp r = spy_status(b, boundary(20));
    c.eq(r.rdata, spy_status_word(1, true, false, 0), "ORBIT at the marker crossing");
    r = spy_status(b, boundary(23) - 1);
    c.eq(r.rdata, spy_status_word(1, true, false, 0), "armed until crossing 23");
    r = spy_status(b, boundary(25));
    c.eq(r.rdata, spy_status_word(3, true, false, 2), "done after crossings 23 and 24");
    c.expect(b.m.spy_run() == std::vector<uint64_t>{23, 24}, "crossings 23 and 24 taken");

    // crossing 23 has number 3 and 24 number 4: S[0] in bit 32, S[2:1] in bits 34:33 of word 0
    c.eq(b.m.spy_word(0, 0) >> 32, 7, "row 0 side bits, start flag and number bits 1:0 of 3");
    c.eq(b.m.spy_word(10, 0) >> 32, 1, "row 10 side bits, start flag and number 4");
    bool rows = true;
    for (int i = 0; i < 2; ++i)
      for (int k = 0; k < kRows; ++k)
        for (int l = 0; l < kNumLanes; ++l) rows = rows && uint32_t(b.m.spy_word(10 * i + k, l)) == spy_payload(l, 23 + i, k);
    c.expect(rows, "rows 0 to 19 hold the payloads of crossings 23 and 24");
    bool rest = true;
    for (int row = 20; row < kSpyRows; ++row) rest = rest && b.m.spy_word(row, 17) == 0;
    c.expect(rest, "rows from 20 untouched");

    c.expect(!b.wr(kSpyRow, 10).err, "SPY_ROW 10 after the run");
    c.eq(b.rd(spy_side_addr(0)).rdata, 1u, "SPY_SIDE[0] of row 10");
    c.eq(b.rd(spy_word_addr(75)).rdata, spy_payload(75, 24, 0), "SPY_WORD[75] of row 10");
    b.wr(kSpyRow, 9);
    c.eq(b.rd(spy_word_addr(64)).rdata, spy_payload(64, 23, 9), "SPY_WORD[64] of row 9");
    c.eq(b.rd(spy_part_addr(1, 0)).rdata, 0xFFFFFFFFu, "SPY_PART[1] lanes 0-31");
    c.eq(b.rd(spy_part_addr(1, 1)).rdata, 0xFFFFFFFFu, "SPY_PART[1] lanes 32-63");
    c.eq(b.rd(spy_part_addr(1, 2)).rdata, 0xFFFu, "SPY_PART[1] lanes 64-75");
    c.eq(b.rd(spy_part_addr(1, 3)).rdata, 0u, "SPY_PART[1] word 3");
    c.eq(b.rd(spy_part_addr(2, 0)).rdata, 0u, "SPY_PART[2] untouched");
  });

  run("spy_missed", [](Check& c) {
    Bench b;
    spy_setup(b, {20, 40, 60});
    b.run_to(150);
    b.wr(kSpyStart, 25);
    c.expect(!b.wr(kSpyCtrl, kSpyArm).err, "ARM");
    ApbResp r = spy_status(b, boundary(40) - 1);
    c.eq(r.rdata, spy_status_word(1, true, false, 0), "ORBIT before the second marker");
    r = b.rd(kSpyStatus);
    c.eq(r.rdata, spy_status_word(1, true, true, 0), "MISSED at the boundary of crossing 40");
    r = spy_status(b, boundary(66));
    c.eq(r.rdata, spy_status_word(1, true, true, 0), "still armed, no run, after number 25 of the next orbit");
    c.expect(b.m.spy_run().empty(), "nothing taken");
    c.expect(b.wr(kSpyStart, 5).err, "SPY_START refused while armed after MISSED");
    c.expect(!b.wr(kSpyCtrl, kSpyDisarm).err, "DISARM");
    r = spy_status(b, boundary(70));
    c.eq(r.rdata, spy_status_word(0, true, true, 0), "idle after DISARM");
    c.expect(!b.wr(kSpyCtrl, kSpyArm).err, "ARM again");
    c.eq(b.rd(kSpyStatus).rdata, spy_status_word(0, true, true, 0), "as of the completion cycle");
    c.eq(b.rd(kSpyStatus).rdata, 1u, "ARM clears ORBIT and MISSED from c + 1");
  });

  run("spy_count_1", [](Check& c) {
    Bench b;
    spy_setup(b, {20});
    b.run_to(150);
    b.wr(kSpyRow, 10);
    b.wr(spy_word_addr(0), 0xCAFE0001u);
    b.wr(spy_part_addr(1, 0), 0x12345678u);
    b.wr(kSpyCount, 1);
    b.wr(kSpyCtrl, kSpyArm);
    // the run ends at 229; a write completing there was set up while running
    b.run_to(boundary(21) - 1);
    c.expect(b.wr(kSpyStart, 9).err, "SPY_START write set up in 228 refused");
    c.expect(!b.wr(kSpyStart, 9).err, "SPY_START write set up in 229 accepted");
    b.run_to(boundary(22));
    c.eq(b.rd(kSpyStatus).rdata, spy_status_word(3, true, false, 1), "done with one crossing");
    c.eq(b.m.spy_word(10, 0), 0xCAFE0001u, "row 10 untouched");
    c.eq(b.m.spy_word(9, 3) & 0xFFFFFFFFu, spy_payload(3, 20, 9), "row 9 written");
    c.eq(b.rd(spy_part_addr(1, 0)).rdata, 0x12345678u, "entry 1 untouched");
    c.eq(b.rd(spy_part_addr(0, 2)).rdata, 0xFFFu, "entry 0 written");
  });

  run("spy_count_12", [](Check& c) {
    Bench b;
    spy_setup(b, {20});
    b.run_to(150);
    for (uint32_t row = 118; row < 128; ++row) {
      b.wr(kSpyRow, row);
      b.wr(spy_word_addr(5), 0xA5A50000u | row);
      b.wr(spy_side_addr(5), 5);
    }
    c.eq(b.rd(kSpyCount).rdata, 12u, "count 12 from reset");
    b.wr(kSpyCtrl, kSpyArm);
    ApbResp r = spy_status(b, boundary(31) + 9);
    c.eq(r.rdata, spy_status_word(2, true, false, 12), "running with 12 taken after the last row");
    r = b.rd(kSpyStatus);
    c.eq(r.rdata, spy_status_word(3, true, false, 12), "done at the boundary of crossing 32");
    c.eq(b.m.spy_run().size(), 12, "12 crossings");
    c.eq(b.m.spy_run().empty() ? 0 : b.m.spy_run().back(), 31, "last crossing 31");
    c.eq(b.m.spy_word(119, 5) & 0xFFFFFFFFu, spy_payload(5, 31, 9), "row 119 is word 9 of crossing 31");
    c.eq(b.m.spy_word(118, 5) & 0xFFFFFFFFu, spy_payload(5, 31, 8), "row 118 overwritten");
    c.eq(b.m.spy_word(60, 5) & 0xFFFFFFFFu, spy_payload(5, 26, 0), "row 60 is word 0 of crossing 26");
    c.eq(b.m.spy_word(120, 5), (5ull << 32) | 0xA5A50078u, "row 120 untouched");
    c.eq(b.m.spy_word(127, 5), (5ull << 32) | 0xA5A5007Fu, "row 127 untouched");
    c.eq(b.m.spy_part(11).count(), kNumLanes, "entry 11 all lanes");
  });

  run("spy_disarm_armed", [](Check& c) {
    Bench b;
    spy_setup(b, {20});
    b.run_to(150);
    b.wr(kSpyCtrl, kSpyArm);
    // DISARM completing in 178: the boundary in 179 is too early, the one in 189 takes it
    b.run_to(boundary(16) - 2);
    c.expect(!b.wr(kSpyCtrl, kSpyDisarm).err, "DISARM accepted while armed");
    c.eq(spy_status(b, boundary(16)).rdata, 1u, "armed at the boundary in c + 1");
    c.eq(spy_status(b, boundary(17) - 1).rdata, 1u, "armed before 189");
    c.eq(b.rd(kSpyStatus).rdata, 0u, "idle from 189");
    b.run_to(boundary(23));
    c.expect(b.m.spy_run().empty(), "no run");
    c.eq(b.rd(kSpyStatus).rdata, 0u, "idle after the marker");
  });

  run("spy_disarm_at_start", [](Check& c) {
    Bench b;
    spy_setup(b, {20});
    b.run_to(150);
    b.wr(kSpyCtrl, kSpyArm);
    b.run_to(boundary(20) - 3);
    b.wr(kSpyCtrl, kSpyDisarm);
    ApbResp r = spy_status(b, boundary(20));
    c.eq(r.rdata & 3, 0u, "idle at the boundary at which the run would start");
    c.eq((r.rdata >> 8) & 15, 0u, "nothing taken");
    b.run_to(boundary(23));
    c.expect(b.m.spy_run().empty(), "no run");
  });

  run("spy_disarm_running", [](Check& c) {
    for (int late = 0; late < 2; ++late) {
      Bench b;
      spy_setup(b, {20});
      b.run_to(150);
      b.wr(kSpyCtrl, kSpyArm);
      // DISARM completing in 247 takes effect at 249 (crossing 23), in 248 at 259 (crossing 24)
      b.run_to(boundary(23) - 3 + late);
      c.expect(!b.wr(kSpyCtrl, kSpyDisarm).err, "DISARM accepted while running");
      int taken = 3 + late;
      uint64_t stop = boundary(23 + late);
      c.eq(spy_status(b, stop - 1).rdata & 3, 2u, "running before the boundary");
      ApbResp r = b.rd(kSpyStatus);
      c.eq(r.rdata, spy_status_word(0, true, false, taken), "idle, ORBIT and crossings taken kept");
      b.run_to(boundary(30));
      c.eq(b.m.spy_run().size(), size_t(taken), "crossings taken");
      c.eq(b.m.spy_word(10 * taken - 1, 0) & 0xFFFFFFFFu, spy_payload(0, 19 + taken, 9), "last crossing whole");
      c.eq(b.m.spy_word(10 * taken, 0), 0, "next row untouched");
      c.eq(b.m.spy_part(taken).count(), 0, "next status entry untouched");
      c.eq(b.rd(kSpyStatus).rdata, spy_status_word(0, true, false, taken), "stays idle");
    }
  });

  run("spy_refused_while_busy", [](Check& c) {
    for (int running = 0; running < 2; ++running) {
      Bench b;
      spy_setup(b, {20});
      b.run_to(150);
      // row 125 is outside every run
      b.wr(kSpyStart, 0);
      b.wr(kSpyRow, 125);
      b.wr(spy_word_addr(1), 0x5555AAAAu);
      b.wr(kSpyCtrl, kSpyArm);
      b.run(1);
      if (running) b.run_to(boundary(24) + 3);
      c.eq(b.rd(kSpyStatus).rdata & 3, running ? 2u : 1u, "state");
      std::string tag = running ? " while running" : " while armed";
      c.expect(b.wr(kSpyStart, 7).err, "SPY_START write" + tag);
      c.expect(b.wr(kSpyCount, 5).err, "SPY_COUNT write" + tag);
      for (uint32_t j = 0; j < 3; ++j) c.expect(b.wr(kSpyMode0 + 4 * j, 1).err, "SPY_MODE write" + tag);
      c.expect(b.wr(kSpyRow, 9).err, "SPY_ROW write" + tag);
      c.expect(b.wr(kSpyCtrl, kSpyArm).err, "ARM" + tag);
      for (uint32_t a : {spy_word_addr(1), spy_side_addr(1), spy_part_addr(5, 0)}) {
        c.expect(b.rd(a).err, "window read" + tag);
        c.expect(b.wr(a, 0x1234).err, "window write" + tag);
      }
      c.expect(!b.rd(kSpyStart).err && !b.rd(kSpyCount).err && !b.rd(kSpyRow).err && !b.rd(kSpyMode0).err,
               "register reads" + tag);
      c.eq(b.rd(kSpyCount).rdata, 12u, "SPY_COUNT unchanged" + tag);
      c.eq(b.m.spy_word(125, 1), 0x5555AAAAu, "row 125 untouched by the refused write" + tag);
      c.expect(!b.wr(kSpyCtrl, kSpyDisarm).err, "DISARM accepted" + tag);
      b.run(25);
      c.eq(b.rd(kSpyStatus).rdata & 3, 0u, "idle after DISARM" + tag);
      c.eq(b.rd(kSpyStart).rdata, 0u, "SPY_START unchanged" + tag);
      c.eq(b.rd(kSpyRow).rdata, 125u, "SPY_ROW unchanged" + tag);
      c.eq(b.rd(kSpyMode0).rdata, 0u, "SPY_MODE0 unchanged" + tag);
      c.expect(!b.wr(kSpyStart, 7).err, "SPY_START write in idle");
    }
  });

  run("spy_register_rules", [](Check& c) {
    Bench b;
    spy_setup(b, {});
    b.run_to(150);
    c.expect(b.wr(kSpyCount, 0).err, "SPY_COUNT 0 refused");
    c.expect(b.wr(kSpyCount, 13).err, "SPY_COUNT 13 refused");
    c.expect(b.wr(kSpyCount, 15).err, "SPY_COUNT 15 refused");
    c.expect(b.wr(kSpyCount, 0x10).err, "SPY_COUNT with [3:0] of 0 refused");
    c.eq(b.rd(kSpyCount).rdata, 12u, "SPY_COUNT unchanged");
    c.expect(!b.wr(kSpyCount, 0x15).err, "SPY_COUNT 0x15 keeps [3:0] = 5");
    c.eq(b.rd(kSpyCount).rdata, 5u, "SPY_COUNT 5");
    c.expect(!b.wr(kSpyCount, 0, 0x2).err, "byte 1 only leaves [3:0] alone");
    c.eq(b.rd(kSpyCount).rdata, 5u, "SPY_COUNT still 5");
    c.expect(!b.wr(kSpyCount, 1).err && !b.wr(kSpyCount, 12).err, "SPY_COUNT 1 and 12");
    c.expect(!b.wr(kSpyStart, 0xFFFFFFFFu).err, "SPY_START all ones");
    c.eq(b.rd(kSpyStart).rdata, 0xFFFu, "SPY_START [11:0]");
    c.expect(!b.wr(kSpyStart, 0xAB00, 0x2).err, "SPY_START byte 1");
    c.eq(b.rd(kSpyStart).rdata, 0xBFFu, "SPY_START byte 1 merged");
    b.wr(kSpyStart, 0);
    c.expect(!b.wr(kSpyMode0 + 8, 0xFFFFFFFFu).err, "SPY_MODE2 all ones");
    c.eq(b.rd(kSpyMode0 + 8).rdata, 0xFFFu, "SPY_MODE2 lanes 64-75");
    c.eq(b.m.spy_playback(75), 1, "lane 75 playback");
    b.wr(kSpyMode0 + 8, 0);
    c.expect(!b.wr(kSpyRow, 0xFF).err, "SPY_ROW all ones");
    c.eq(b.rd(kSpyRow).rdata, 0x7Fu, "SPY_ROW [6:0]");
    c.expect(b.wr(kSpyStatus, 0).err, "SPY_STATUS is read-only");
    c.expect(b.wr(0x0320, 0).err && b.rd(0x0320).err, "0x0320 unmapped");
    c.expect(b.wr(kSpyCtrl, kSpyArm | kSpyDisarm).err, "ARM with DISARM refused");
    c.eq(b.rd(kSpyStatus).rdata, 0u, "still idle");
    c.expect(!b.wr(kSpyCtrl, kSpyArm, 0x2).err, "ARM without byte 0 strobe accepted");
    c.eq(b.rd(kSpyStatus).rdata, 0u, "and has no effect");
    c.expect(!b.wr(kSpyCtrl, kSpyDisarm).err, "DISARM in idle");
    c.expect(!b.wr(kSpyCtrl, kSpyArm).err, "ARM right after");
    b.run(30);
    c.eq(b.rd(kSpyStatus).rdata, 1u, "DISARM in idle had no effect");
  });

  run("spy_window_rules", [](Check& c) {
    Bench b;
    spy_setup(b, {});
    b.run_to(150);
    b.wr(kSpyRow, 3);
    c.expect(!b.wr(spy_word_addr(2), 0xDEADBEEFu).err, "SPY_WORD write");
    c.expect(!b.wr(spy_side_addr(2), 0xFFFFFFFFu).err, "SPY_SIDE write");
    b.wr(kSpyRow, 4);
    b.wr(spy_word_addr(2), 0x01234567u);
    b.wr(spy_side_addr(2), 0xA);
    c.eq(b.rd(spy_side_addr(2)).rdata, 2u, "SPY_SIDE keeps [2:0]");
    b.wr(kSpyRow, 3);
    c.eq(b.rd(spy_word_addr(2)).rdata, 0xDEADBEEFu, "SPY_WORD of row 3");
    c.eq(b.rd(spy_side_addr(2)).rdata, 7u, "SPY_SIDE of row 3");
    c.eq(b.m.spy_word(3, 2), 0x7DEADBEEFull, "35-bit word of row 3");
    c.eq(b.m.spy_word(4, 2), 0x201234567ull, "35-bit word of row 4");
    c.expect(b.wr(spy_word_addr(2), 0, 0x7).err, "pstrb 0x7 refused");
    c.eq(b.rd(spy_word_addr(2)).rdata, 0xDEADBEEFu, "and has no effect");
    c.expect(!b.wr(spy_part_addr(11, 3), 0xFFFFFFFFu).err, "SPY_PART word 3 write accepted");
    c.eq(b.rd(spy_part_addr(11, 3)).rdata, 0u, "SPY_PART word 3 reads 0");
    c.expect(!b.wr(spy_part_addr(11, 2), 0xFFFFFFFFu).err, "SPY_PART word 2 write");
    c.eq(b.rd(spy_part_addr(11, 2)).rdata, 0xFFFu, "lanes past 75 read 0");
    b.wr(spy_part_addr(0, 1), 0x80000001u);
    c.expect(b.m.spy_part(0)[32] && b.m.spy_part(0)[63] && !b.m.spy_part(0)[33], "SPY_PART[0] lanes 32 and 63");
    for (uint32_t a : {0x9260u, 0x93FCu, 0x94C0u, 0x9800u, 0x9FFCu}) {
      c.expect(b.rd(a).err, "unmapped window read");
      c.expect(b.wr(a, 0).err, "unmapped window write");
    }
    c.expect(!b.rd(spy_side_addr(75)).err && !b.rd(spy_part_addr(11, 3)).err, "last mapped words");
  });

  run("spy_playback", [](Check& c) {
    Bench b;
    spy_setup(b, {20});
    b.run_to(150);
    for (uint32_t k = 0; k < 10; ++k) {
      b.wr(kSpyRow, k);
      b.wr(spy_word_addr(5), 0x11110000u | k);
      b.wr(spy_word_addr(6), 0x22220000u | k);
      b.wr(spy_side_addr(6), 5);
    }
    // entry 0: lane 6 took part, lane 5 did not
    b.wr(spy_part_addr(0, 0), 1u << 6);
    b.wr(kSpyMode0, (1u << 5) | (1u << 6));
    b.wr(kSpyCount, 1);
    b.wr(kSpyCtrl, kSpyArm);
    b.run_to(boundary(21) + 2);
    const CrossingResult* x = b.m.crossing(20);
    c.expect(x != nullptr, "crossing 20 kept");
    if (!x) return;
    c.eq(x->spy_slot, 0, "crossing 20 is run crossing 0");
    c.expect(x->taking_part[5] && x->taking_part[6], "both lanes take part by their receiver");
    c.expect(x->playback[5] && x->playback[6] && !x->playback[7], "playback lanes");
    c.expect(!x->part_used[5] && x->part_used[6], "held status decides");
    bool zero = true, played = true, own = true;
    for (int k = 0; k < kRows; ++k) {
      zero = zero && x->payload[5][k] == 0;
      played = played && x->payload[6][k] == (0x22220000u | uint32_t(k));
      own = own && x->payload[7][k] == spy_payload(7, 20, k);
    }
    c.expect(zero, "status bit 0 plays zero payloads");
    c.expect(played, "status bit 1 plays the held payloads");
    c.expect(own, "spy lane keeps its own payload");
    c.eq(x->em_code[4][6], 2, "played word 2 gives EM code of ring 4");
    c.eq(x->had_code[5][6], 0x22, "played word 2 gives HAD code of ring 5");
    c.eq(x->em_code[4][5], 0, "lane 5 gives zero towers");
    c.expect(x->lane_err.none(), "real frames without errors");
    c.eq(b.m.spy_word(2, 6), (5ull << 32) | 0x22220002u, "playback row unchanged");
    c.eq(b.m.spy_word(2, 5), 0x11110002u, "playback row of lane 5 unchanged");
    c.expect(!b.m.spy_part(0)[5] && b.m.spy_part(0)[6] && b.m.spy_part(0)[7], "status bits kept and captured");
    c.eq(b.m.spy_word(0, 7) >> 32, 1, "spy lane word 0 side bits of number 0");
  });

  run("spy_capture_unlocked", [](Check& c) {
    Bench b;
    spy_setup(b, {20});
    b.skew[9] = 4;
    b.skew[11] = 2;
    // lane 11 never locks: a payload bit of word 5 is flipped after the CRC
    b.corrupt = [](int l, uint64_t, std::array<uint64_t, kRows>& f) {
      if (l == 11) f[5] ^= 1;
    };
    b.run_to(150);
    b.wr(0x0020, ~(1u << 9));
    b.wr(kSpyCount, 1);
    b.wr(kSpyCtrl, kSpyArm);
    b.run_to(boundary(21) + 2);
    c.expect(b.m.lane(9).locked && b.m.lane(9).skew == 4, "lane 9 locked at skew 4");
    c.expect(!b.m.lane(11).locked && b.m.lane(11).skew == 0, "lane 11 unlocked, LANE_STAT skew 0");
    c.expect(!b.m.spy_part(0)[9] && !b.m.spy_part(0)[11] && b.m.spy_part(0)[10], "status of lanes 9, 10, 11");
    bool lane9 = true, lane11 = true;
    for (int k = 0; k < kRows; ++k) {
      lane9 = lane9 && uint32_t(b.m.spy_word(k, 9)) == spy_payload(9, 20, k);
      // read at skew 0: words 8 and 9 of crossing 19, then words 0 to 7 of crossing 20
      uint32_t want = k < 2 ? spy_payload(11, 19, k + 8) : spy_payload(11, 20, k - 2) ^ uint32_t(k == 7);
      lane11 = lane11 && uint32_t(b.m.spy_word(k, 11)) == want;
    }
    c.expect(lane9, "disabled lane captured at its skew");
    c.expect(lane11, "unlocked lane captured at the skew of LANE_STAT");
    c.eq(b.m.spy_word(2, 11) >> 32, 1, "lane 11 row 2 is word 0 of crossing 20");
  });

  run("spy_resync_and_marker_in_run", [](Check& c) {
    Bench b;
    spy_setup(b, {20, 23});
    b.resyncs.insert(22);
    b.run_to(150);
    for (uint32_t i = 0; i < 4; ++i) {
      b.wr(kSpyRow, 10 * i + 3);
      b.wr(spy_word_addr(6), 0x66000000u | i);
      b.wr(spy_part_addr(int(i), 0), 1u << 6);
    }
    b.wr(kSpyMode0, 1u << 6);
    b.wr(kSpyCount, 4);
    b.wr(kSpyCtrl, kSpyArm);
    b.run_to(boundary(25));
    c.expect(b.m.spy_run() == std::vector<uint64_t>{20, 21, 22, 23}, "run goes on through the resync and marker");
    c.eq(b.rd(kSpyStatus).rdata, spy_status_word(3, true, false, 4), "done, MISSED clear");
    // locks drop at the boundary of crossing 22, before its status is taken
    c.eq(b.m.spy_part(1).count(), kNumLanes, "entry 1 all lanes");
    c.expect(b.m.spy_part(2).count() == 1 && b.m.spy_part(2)[6], "entry 2 only the playback lane");
    c.expect(b.m.spy_part(3).count() == 1 && b.m.spy_part(3)[6], "entry 3 only the playback lane");
    const CrossingResult* x = b.m.crossing(23);
    c.expect(x && !x->taking_part[6] && x->part_used[6], "playback lane plays its held status after the drop");
    c.expect(x && x->payload[6][3] == 0x66000003u, "held payload of crossing 3 of the run");
    c.expect(x && x->payload[7][3] == 0, "spy lane gives zero payload after the drop");
    c.eq(uint32_t(b.m.spy_word(33, 7)), spy_payload(7, 23, 3), "unlocked spy lane still captured");
  });

  run("spy_reset_during_run", [](Check& c) {
    Bench b;
    spy_setup(b, {20});
    b.run_to(150);
    b.wr(kSpyStart, 0);
    b.wr(kSpyCount, 6);
    b.wr(kSpyMode0 + 4, 3);
    b.wr(kSpyCtrl, kSpyArm);
    b.run_to(boundary(22) + 4);
    c.eq(b.m.spy_state() == SpyState::running, 1, "running before the reset");
    c.expect(b.m.spy_word(0, 0) != 0, "row 0 written");
    b.reset();
    b.run(3);
    ApbResp r = b.rd(kSpyStatus);
    c.eq(r.rdata, 0x10u, "idle and clearing after reset");
    c.eq(b.rd(kSpyCount).rdata, 12u, "SPY_COUNT reset");
    c.eq(b.rd(kSpyMode0 + 4).rdata, 0u, "SPY_MODE1 reset");
    c.eq(b.m.spy_word(0, 0), 0, "buffer cleared");
    c.eq(b.m.spy_part(0).count(), 0, "status cleared");
  });

  std::printf("%d failure(s)\n", failures);
  return failures ? 1 : 0;
}
