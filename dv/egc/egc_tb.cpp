#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Veul_egc.h"
#include "eul_model.h"
#include "verilated.h"

namespace {

using eul::kCols;
using eul::kEgcSlots;
using eul::kRings;
using eul::kRows;
using eul::calc::EgCand;
using eul::calc::EgcConfig;
using eul::calc::EgcRows;
using eul::calc::TowerGrid;

// tower_row_t: towers from bit 0 ({had, em} per tower, ring-in-row major), occupancy, header
constexpr int kEtW = 10;
constexpr int kTowerW = 2 * kEtW;
constexpr int kOccLsb = 2 * kCols * kTowerW;
constexpr int kHdrLsb = kOccLsb + 2 * 7;
constexpr int kTagW = 15;
constexpr int kRowLsb = kHdrLsb + kTagW;
constexpr int kValidBit = kRowLsb + 4;

// eg_row_t: candidates from bit 0, then the header
constexpr int kCandW = 24;
constexpr int kOutHdrLsb = kEgcSlots * kCandW;

// egc_cfg_t: iso_frac [7:0], had_frac [15:8], seed_thr [25:16]
constexpr int kCfgW = 26;

constexpr int kLatency = 10;

template <class W>
void put(W& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    if ((v >> i) & 1u)
      w[b / 32] |= (1u << (b % 32));
    else
      w[b / 32] &= ~(1u << (b % 32));
  }
}

template <class W>
uint64_t get(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v |= uint64_t((w[b / 32] >> (b % 32)) & 1u) << i;
  }
  return v;
}

struct Crossing {
  TowerGrid grid{};
  uint32_t tag = 0;
  int bank = 0;
  EgcRows expect{};
  uint64_t row0_edge = 0;
};

struct Expected {
  uint64_t edge;
  int row;
  uint32_t tag;
  std::array<EgCand, kEgcSlots> cand;
  size_t crossing;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : ctx_(new VerilatedContext), dut_(new Veul_egc(ctx_.get())), rng_(seed) {
    ctx_->fatalOnError(false);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    drive_idle();
    dut_->eval();
    for (int i = 0; i < 3; ++i) cycle();
    dut_->rst_ni = 1;
    for (int i = 0; i < 3; ++i) cycle();
  }

  ~Bench() { dut_->final(); }

  std::mt19937_64& rng() { return rng_; }

  void set_bank(int b, const EgcConfig& c) {
    bank_cfg_[b] = c;
    uint64_t word = uint64_t(c.iso_frac) | (uint64_t(c.had_frac) << 8) | (uint64_t(c.seed_thr) << 16);
    uint64_t all = dut_->cfg_i;
    all &= ~(((1ull << kCfgW) - 1) << (kCfgW * b));
    all |= word << (kCfgW * b);
    dut_->cfg_i = all;
  }

  const EgcConfig& bank_cfg(int b) const { return bank_cfg_[b]; }

  // runs the crossings with gap(n) idle cycles after crossing n
  std::string run(std::vector<Crossing>& xs, const std::function<int(size_t)>& gap) {
    err_.clear();
    expected_.clear();
    int errors_before = ctx_->errorCount();
    size_t candidates = 0;
    for (size_t n = 0; n < xs.size(); ++n) {
      Crossing& x = xs[n];
      x.expect = eul::calc::egc(x.grid, bank_cfg_[x.bank]);
      for (auto& row : x.expect)
        for (auto& cand : row) candidates += cand.valid;
      for (int k = 0; k < kRows; ++k) {
        drive_row(x, k);
        expected_.push_back({edge_ + kLatency, k, x.tag, x.expect[k], n});
        cycle();
      }
      for (int g = gap(n); g > 0; --g) {
        drive_idle();
        cycle();
      }
    }
    drive_idle();
    for (int i = 0; i < kLatency + 4; ++i) cycle();
    if (err_.empty() && !expected_.empty()) err_ = "rows missing at the output";
    if (err_.empty() && ctx_->errorCount() != errors_before) err_ = "assertion failed in the design";
    if (err_.empty() && candidates == 0) err_ = "the model made no candidate, so the case checks nothing";
    return err_;
  }

 private:
  void drive_row(const Crossing& x, int k) {
    for (int p = 0; p < 2; ++p)
      for (int c = 0; c < kCols; ++c) {
        const auto& t = x.grid[2 * k + p][c];
        int lsb = (p * kCols + c) * kTowerW;
        put(dut_->row_i, lsb, kEtW, t.em);
        put(dut_->row_i, lsb + kEtW, kEtW, t.had);
      }
    put(dut_->row_i, kOccLsb, 14, rng_());
    put(dut_->row_i, kHdrLsb, kTagW, x.tag);
    put(dut_->row_i, kRowLsb, 4, k);
    put(dut_->row_i, kValidBit, 1, 1);
  }

  // idle cycles carry junk towers that must never reach a crossing
  void drive_idle() {
    for (int i = 0; i < kOccLsb / 32; ++i) dut_->row_i[i] = rng_();
    put(dut_->row_i, kOccLsb, 14, rng_());
    put(dut_->row_i, kHdrLsb, kTagW, rng_());
    put(dut_->row_i, kRowLsb, 4, rng_() % 10);
    put(dut_->row_i, kValidBit, 1, 0);
  }

  void cycle() {
    dut_->eval();
    sample();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++edge_;
  }

  void sample() {
    bool valid = get(dut_->row_o, kOutHdrLsb + kTagW + 4, 1);
    const Expected* e = nullptr;
    if (!expected_.empty() && expected_.front().edge == edge_) e = &expected_.front();
    if (err_.empty()) check(valid, e);
    if (e) expected_.pop_front();
  }

  void check(bool valid, const Expected* e) {
    char buf[320];
    if (!e) {
      if (valid) {
        std::snprintf(buf, sizeof buf, "row valid at edge %llu with no row due", (unsigned long long)edge_);
        err_ = buf;
      }
      return;
    }
    uint32_t tag = get(dut_->row_o, kOutHdrLsb, kTagW);
    int row = int(get(dut_->row_o, kOutHdrLsb + kTagW, 4));
    if (!valid || row != e->row || tag != e->tag) {
      std::snprintf(buf, sizeof buf, "crossing %zu row %d due at edge %llu: got valid %d row %d tag %x, expected tag %x",
                    e->crossing, e->row, (unsigned long long)edge_, int(valid), row, tag, e->tag);
      err_ = buf;
      return;
    }
    for (int j = 0; j < kEgcSlots; ++j) {
      uint64_t w = get(dut_->row_o, j * kCandW, kCandW);
      EgCand got;
      got.et = w & 0xFFF;
      got.phi = (w >> 12) & 0x3F;
      got.eta = (w >> 18) & 0x1F;
      got.valid = (w >> 23) & 1;
      const EgCand& x = e->cand[j];
      bool same = got.valid == x.valid;
      if (same && x.valid) same = got.et == x.et && got.eta == x.eta && got.phi == x.phi;
      if (same && !x.valid) same = (w == 0);
      if (!same) {
        std::snprintf(buf, sizeof buf,
                      "crossing %zu row %d candidate %d: expected valid %d eta %d phi %d et %d, got valid %d eta %d "
                      "phi %d et %d",
                      e->crossing, e->row, j, int(x.valid), x.eta, x.phi, x.et, int(got.valid), got.eta, got.phi,
                      got.et);
        err_ = buf;
        return;
      }
    }
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Veul_egc> dut_;
  std::mt19937_64 rng_;
  uint64_t edge_ = 0;
  std::deque<Expected> expected_;
  std::array<EgcConfig, 2> bank_cfg_{};
  std::string err_;
};

// grid builders
struct Gen {
  std::mt19937_64& rng;

  int uni(int lo, int hi) { return lo + int(rng() % uint64_t(hi - lo + 1)); }
  bool chance(int pct) { return uni(0, 99) < pct; }

  static void add(TowerGrid& g, int r, int c, int em, int had) {
    if (r < 0 || r >= kRings) return;
    auto& t = g[r][((c % kCols) + kCols) % kCols];
    t.em = uint16_t(std::min(1023, t.em + em));
    t.had = uint16_t(std::min(1023, t.had + had));
  }

  void noise(TowerGrid& g, int pct, int max) {
    for (auto& ring : g)
      for (auto& t : ring)
        if (chance(pct)) {
          t.em = uint16_t(uni(0, max));
          t.had = uint16_t(uni(0, max));
        }
  }

  // an electromagnetic shower: a core with some spread, a little hadronic leakage
  void shower(TowerGrid& g, int r, int c, int core, int had_pct, int spread_pct) {
    add(g, r, c, core, core * had_pct / 100);
    for (int dr = -1; dr <= 1; ++dr)
      for (int dc = -1; dc <= 1; ++dc) {
        if (!dr && !dc) continue;
        if (chance(60)) add(g, r + dr, c + dc, core * uni(0, spread_pct) / 100, uni(0, core * had_pct / 200 + 1));
      }
  }

  // activity in the 5x5 ring around a tower
  void halo(TowerGrid& g, int r, int c, int level) {
    for (int dr = -2; dr <= 2; ++dr)
      for (int dc = -2; dc <= 2; ++dc)
        if ((std::abs(dr) == 2 || std::abs(dc) == 2) && chance(50)) add(g, r + dr, c + dc, uni(0, level), uni(0, level));
  }

  // small alphabet, so that neighbours and windows are often equal
  void ties(TowerGrid& g) {
    static const int v[] = {0, 0, 9, 12, 12, 12, 40, 40};
    for (auto& ring : g)
      for (auto& t : ring) {
        t.em = uint16_t(v[uni(0, 7)]);
        t.had = uint16_t(chance(20) ? uni(0, 3) : 0);
      }
  }
};

EgcConfig random_cfg(Gen& gen) {
  EgcConfig c;
  c.seed_thr = uint16_t(gen.chance(70) ? gen.uni(0, 40) : gen.uni(0, 1023));
  c.had_frac = uint8_t(gen.chance(20) ? (gen.chance(50) ? 0 : 255) : gen.uni(0, 64));
  c.iso_frac = uint8_t(gen.chance(20) ? (gen.chance(50) ? 0 : 255) : gen.uni(0, 96));
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + std::strlen("+seed="), nullptr, 10);
  Bench bench(seed);
  Gen gen{bench.rng()};
  int failed = 0;

  auto no_gap = [](size_t) { return 0; };
  EgcConfig reset_cfg;  // register reset values
  EgcConfig loose;
  loose.seed_thr = 8;
  loose.had_frac = 255;
  loose.iso_frac = 255;

  EgcConfig cut_a, cut_b;
  cut_a.seed_thr = 8;
  cut_a.had_frac = 12;
  cut_a.iso_frac = 20;
  cut_b.seed_thr = 30;
  cut_b.had_frac = 40;
  cut_b.iso_frac = 7;

  struct Case {
    std::string name;
    int crossings;
    std::function<void(Crossing&, size_t)> make;
    std::function<int(size_t)> gap;
    std::array<EgcConfig, 2> cfg;
    bool random_cfg;
  };

  std::vector<Case> cases;
  cases.push_back({"sparse_showers", 200,
                   [&](Crossing& x, size_t) {
                     gen.noise(x.grid, 10, 6);
                     for (int s = gen.uni(1, 12); s > 0; --s)
                       gen.shower(x.grid, gen.uni(0, 19), gen.uni(0, 63), gen.uni(10, 700), gen.uni(0, 40), 50);
                   },
                   no_gap, {reset_cfg, reset_cfg}, false});
  cases.push_back({"isolation", 200,
                   [&](Crossing& x, size_t) {
                     gen.noise(x.grid, 5, 3);
                     for (int s = gen.uni(2, 8); s > 0; --s) {
                       int r = gen.uni(0, 19), c = gen.uni(0, 63), core = gen.uni(30, 500);
                       gen.shower(x.grid, r, c, core, gen.uni(0, 30), 40);
                       if (gen.chance(50)) gen.halo(x.grid, r, c, core * gen.uni(1, 30) / 100);
                     }
                   },
                   no_gap, {}, true});
  cases.push_back({"hadronic_fraction", 150,
                   [&](Crossing& x, size_t) {
                     for (int s = gen.uni(2, 10); s > 0; --s)
                       gen.shower(x.grid, gen.uni(0, 19), gen.uni(0, 63), gen.uni(20, 900), gen.uni(0, 100), 30);
                   },
                   no_gap, {}, true});
  cases.push_back({"ties", 200, [&](Crossing& x, size_t) { gen.ties(x.grid); }, no_gap, {loose, loose}, false});
  cases.push_back({"ties_cut", 200, [&](Crossing& x, size_t) { gen.ties(x.grid); }, no_gap, {}, true});
  cases.push_back({"phi_seam", 200,
                   [&](Crossing& x, size_t) {
                     gen.noise(x.grid, 5, 4);
                     for (int s = gen.uni(1, 6); s > 0; --s) {
                       static const int cols[] = {61, 62, 63, 0, 1, 2};
                       gen.shower(x.grid, gen.uni(0, 19), cols[gen.uni(0, 5)], gen.uni(10, 400), gen.uni(0, 20), 90);
                     }
                     if (gen.chance(30)) {
                       int r = gen.uni(0, 19), v = gen.uni(9, 200);
                       x.grid[r][63].em = uint16_t(v);
                       x.grid[r][0].em = uint16_t(v);
                     }
                   },
                   no_gap, {}, true});
  cases.push_back({"ring_edges", 200,
                   [&](Crossing& x, size_t) {
                     gen.noise(x.grid, 5, 4);
                     for (int s = gen.uni(1, 8); s > 0; --s) {
                       static const int rings[] = {0, 1, 2, 17, 18, 19};
                       gen.shower(x.grid, rings[gen.uni(0, 5)], gen.uni(0, 63), gen.uni(10, 600), gen.uni(0, 20), 70);
                     }
                   },
                   no_gap, {}, true});
  cases.push_back({"ring_pair_boundaries", 200,
                   [&](Crossing& x, size_t) {
                     gen.noise(x.grid, 5, 4);
                     for (int s = gen.uni(2, 10); s > 0; --s) {
                       int k = gen.uni(0, 9), c = gen.uni(0, 63), core = gen.uni(10, 600);
                       int r = gen.chance(50) ? 2 * k + 1 : 2 * k;
                       gen.shower(x.grid, r, c, core, gen.uni(0, 20), 95);
                       if (gen.chance(40)) gen.add(x.grid, r + (r % 2 ? 1 : -1), c, core, 0);
                     }
                   },
                   no_gap, {}, true});
  // energy at the bottom of one crossing and the top of the next, and junk between them
  cases.push_back({"back_to_back_edges", 200,
                   [&](Crossing& x, size_t n) {
                     for (int c = 0; c < kCols; ++c) {
                       int edge_ring = (n % 2) ? 19 : 0, near = (n % 2) ? 18 : 1;
                       if (gen.chance(50)) x.grid[edge_ring][c] = {uint16_t(gen.uni(0, 1023)), uint16_t(gen.uni(0, 1023))};
                       if (gen.chance(30)) x.grid[near][c] = {uint16_t(gen.uni(0, 300)), uint16_t(gen.uni(0, 100))};
                     }
                     for (int s = gen.uni(1, 4); s > 0; --s)
                       gen.shower(x.grid, (n % 2) ? gen.uni(0, 2) : gen.uni(17, 19), gen.uni(0, 63), gen.uni(10, 600),
                                  gen.uni(0, 20), 50);
                   },
                   no_gap, {}, true});
  cases.push_back({"gaps", 150,
                   [&](Crossing& x, size_t) {
                     gen.noise(x.grid, 10, 6);
                     for (int s = gen.uni(1, 10); s > 0; --s)
                       gen.shower(x.grid, gen.uni(0, 19), gen.uni(0, 63), gen.uni(10, 700), gen.uni(0, 40), 60);
                   },
                   [&](size_t) { return gen.chance(50) ? 0 : gen.uni(1, 13); }, {}, true});
  cases.push_back({"dense_random", 100,
                   [&](Crossing& x, size_t) {
                     int max = gen.chance(50) ? 1023 : 60;
                     for (auto& ring : x.grid)
                       for (auto& t : ring) t = {uint16_t(gen.uni(0, max)), uint16_t(gen.uni(0, max))};
                   },
                   no_gap, {loose, reset_cfg}, false});
  cases.push_back({"saturated", 40,
                   [&](Crossing& x, size_t n) {
                     if (n % 2 == 0) {
                       for (auto& ring : x.grid)
                         for (auto& t : ring) t = {uint16_t(gen.chance(70) ? 1023 : gen.uni(1000, 1023)), 1023};
                       return;
                     }
                     // full 2x2 clusters with up to seven full towers in their 5x5 ring
                     for (int r = gen.uni(0, 2); r < kRings - 1; r += 6)
                       for (int c = gen.uni(0, 5); c < kCols - 1; c += 6) {
                         for (int d = 0; d < 4; ++d) x.grid[r + d / 2][c + d % 2] = {1023, 1023};
                         for (int h = gen.uni(0, 7); h > 0; --h) {
                           int dr = gen.uni(-1, 2), dc = gen.chance(50) ? -1 : 2;
                           if (gen.chance(50)) std::swap(dr, dc);
                           if (r + dr >= 0 && r + dr < kRings) x.grid[r + dr][(c + dc + kCols) % kCols].had = 1023;
                         }
                       }
                   },
                   no_gap, {loose, loose}, false});
  // clusters placed on both sides of each cut: 64 H against had_frac E and 64 I against iso_frac E
  cases.push_back({"cut_boundaries", 200,
                   [&](Crossing& x, size_t) {
                     const EgcConfig& cfg = bench.bank_cfg(x.bank);
                     for (int r = 2; r < kRings - 2; r += 6)
                       for (int c = gen.uni(0, 7); c < kCols; c += 8) {
                         int m = gen.uni(1, 15), e = 64 * m;
                         int h = cfg.had_frac * m + gen.uni(-1, 1);
                         int i = cfg.iso_frac * m + gen.uni(-1, 1);
                         if (gen.chance(50)) h = gen.uni(0, 3);
                         else if (gen.chance(50)) i = gen.uni(0, 3);
                         if (h < 0 || h > 1023 || i < 0 || i > 1023 || e <= cfg.seed_thr) continue;
                         x.grid[r][c] = {uint16_t(e), uint16_t(h)};
                         x.grid[r - 2][(c + kCols - 2) % kCols].had = uint16_t(i);
                       }
                   },
                   no_gap, {cut_a, cut_b}, false});
  cases.push_back({"bank_switch", 200,
                   [&](Crossing& x, size_t) {
                     gen.noise(x.grid, 10, 8);
                     for (int s = gen.uni(2, 12); s > 0; --s)
                       gen.shower(x.grid, gen.uni(0, 19), gen.uni(0, 63), gen.uni(5, 400), gen.uni(0, 40), 50);
                   },
                   no_gap, {}, true});

  int xnum = 0;
  for (auto& c : cases) {
    for (int b = 0; b < 2; ++b) bench.set_bank(b, c.random_cfg ? random_cfg(gen) : c.cfg[b]);
    std::vector<Crossing> xs(c.crossings);
    for (size_t n = 0; n < xs.size(); ++n) {
      Crossing& x = xs[n];
      x.bank = c.random_cfg ? gen.uni(0, 1) : int(n % 2);
      c.make(x, n);
      xnum = (xnum + 1) % 4096;
      // tag: xnum [14:3], first [2], bank [1], trig_en [0]
      x.tag = (uint32_t(xnum) << 3) | (gen.chance(10) ? 4u : 0u) | (uint32_t(x.bank) << 1) | (gen.chance(90) ? 1u : 0u);
    }
    std::string err = bench.run(xs, c.gap);
    if (err.empty()) {
      std::printf("TEST egc_%s PASS\n", c.name.c_str());
    } else {
      std::printf("TEST egc_%s FAIL %s\n", c.name.c_str(), err.c_str());
      ++failed;
    }
  }
  return failed ? 1 : 0;
}
