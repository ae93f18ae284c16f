#include "stim.h"

#include <algorithm>
#include <cstdlib>

#include "eul_regs.h"

namespace tb {

uint64_t cond_count(unsigned object, unsigned thr, unsigned eta_min, unsigned eta_max, unsigned select,
                    unsigned min_count) {
  return 1ull | (static_cast<uint64_t>(object & 3) << 3) | (static_cast<uint64_t>((object >> 2) & 1) << 52) |
         (static_cast<uint64_t>(thr & 0xFFFF) << 5) | (static_cast<uint64_t>(eta_min & 0x7F) << 21) |
         (static_cast<uint64_t>(eta_max & 0x7F) << 28) | (static_cast<uint64_t>(select & 0xFF) << 35) |
         (static_cast<uint64_t>(min_count & 0xF) << 43);
}

uint64_t cond_sum(unsigned bit) { return 2ull | (static_cast<uint64_t>(bit & 31) << 3); }

namespace {

void put(eul::calc::CondWord& w, int lo, int width, uint64_t value) {
  for (int b = 0; b < width; ++b)
    if ((value >> b) & 1u) w[(lo + b) / 32] |= 1u << ((lo + b) % 32);
}

}  // namespace

eul::calc::CondWord cond_pair(const PairLeg& a, const PairLeg& b, const PairWindows& w) {
  eul::calc::CondWord c{};
  put(c, 0, 3, 4);
  put(c, 3, 2, a.list);
  put(c, 52, 1, a.list >> 2);
  put(c, 5, 16, a.thr);
  put(c, 21, 7, a.eta_min);
  put(c, 28, 7, a.eta_max);
  put(c, 35, 8, a.select);
  put(c, 47, 2, b.list);
  put(c, 53, 1, b.list >> 2);
  put(c, 49, 1, w.deta);
  put(c, 50, 1, w.dphi);
  put(c, 51, 1, w.m2);
  put(c, 56, 8, b.select);
  put(c, 64, 16, b.thr);
  put(c, 80, 7, b.eta_min);
  put(c, 87, 7, b.eta_max);
  put(c, 96, 8, w.dphi_min);
  put(c, 104, 8, w.dphi_max);
  put(c, 112, 7, w.deta_min);
  put(c, 119, 7, w.deta_max);
  put(c, 128, 32, w.m2_min);
  put(c, 160, 32, w.m2_max);
  return c;
}

const uint32_t kFirstOnly = truth_table([](bool c0, bool, bool, bool, bool v) { return c0 && !v; });

void random_skews(Env& env, int lo, int hi) {
  for (int l = 0; l < kLanes; ++l) env.skew[l] = static_cast<int>(env.gen.uniform(lo, hi));
}

void traffic(Env& env, Event& ev, double occupancy) {
  Gen& g = env.gen;
  g.pileup(ev, occupancy, 8);
  std::vector<std::pair<int, int>> photons;
  int showers = static_cast<int>(g.uniform(0, 3));
  for (int i = 0; i < showers; ++i) {
    int r = static_cast<int>(g.uniform(0, kRings - 1)), c = static_cast<int>(g.uniform(0, kColumns - 1));
    bool electron = g.chance(0.5);
    g.shower(ev, r, c, g.uniform(20, 200), electron);
    if (!electron) photons.push_back({r, c});
  }
  for (int i = static_cast<int>(g.uniform(0, 2)); i > 0; --i)
    g.jet(ev, static_cast<int>(g.uniform(0, 9)), static_cast<int>(g.uniform(0, 31)), g.uniform(20, 400));
  g.stray_tracks(ev, static_cast<int>(g.uniform(0, 12)), photons, 4, 4);
  g.random_muons(ev, static_cast<int>(g.uniform(0, 4)));
}

void standard_thresholds(Env& env) {
  env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), 12);
  env.write_ok(EUL_SHADOW(EUL_BANK_JET_THR), 20);
  for (unsigned t = 0; t < 4; ++t) env.write_ok(EUL_SHADOW(EUL_BANK_MUO_PT_THR(t)), 20 + 100 * t);
  for (unsigned t = 0; t < 8; ++t) {
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_ET_THR(t)), 50u << t);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_HT_THR(t)), 30u << t);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_MET2_THR(t)), 4u << (2 * t));
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_MHT2_THR(t)), 4u << (2 * t));
  }
}

int tau_showers(Env& env, Event& ev, int count, unsigned et_lo, unsigned et_hi, double isolated) {
  Gen& g = env.gen;
  std::vector<std::pair<int, int>> used;
  for (int i = 0; i < count; ++i) {
    bool edge = g.chance(0.35);
    int row = 0, col = 0;
    bool apart = false;
    for (int tries = 0; tries < 50 && !apart; ++tries) {
      row = static_cast<int>(g.uniform(0, kStRows - 1));
      col = static_cast<int>(g.uniform(0, kStColumns - 1));
      if (edge && g.chance(0.5))
        row = g.chance(0.5) ? 0 : kStRows - 1;
      else if (edge)
        col = g.chance(0.5) ? 0 : kStColumns - 1;
      apart = true;
      for (auto [r, c] : used) {
        int dc = std::abs(c - col);
        dc = std::min(dc, kStColumns - dc);
        if (std::abs(r - row) < 3 && dc < 3) apart = false;
      }
    }
    if (!apart) continue;
    used.push_back({row, col});
    g.tau(ev, g.random_tau(row, col, g.uniform(et_lo, et_hi), g.chance(isolated)));
  }
  return static_cast<int>(used.size());
}

uint64_t random_menu(Env& env, const RandomMenu& menu) {
  Gen& g = env.gen;
  // condition 0 is true, the last one stays false for the vetoes that should never fire
  env.write_cond(0, 3);
  for (int i = 1; i < menu.conditions; ++i) {
    switch (g.uniform(0, 5)) {
      case 0: env.write_cond(i, cond_sum(g.uniform(0, 31))); break;
      case 1: env.write_cond(i, 3); break;
      case 2: {
        unsigned lo = g.uniform(0, 10);
        env.write_cond(i, cond_count(egamma, g.uniform(10, 80), lo, lo + g.uniform(0, 19), g.uniform(1, 7), 1));
        break;
      }
      case 3: env.write_cond(i, cond_count(jet, g.uniform(10, 200), 0, g.uniform(3, 9), 0, g.uniform(1, 2))); break;
      case 4: env.write_cond(i, cond_count(muon, g.uniform(0, 300), 0, 127, g.uniform(0, 0x1F), 1)); break;
      default: env.write_cond(i, cond_count(egamma, g.uniform(10, 60), 0, 19, 7, g.uniform(0, 2))); break;
    }
  }
  uint64_t mask = 0;
  for (int a = 0; a < menu.algorithms; ++a) {
    std::array<int, 4> cond{};
    for (auto& c : cond) c = static_cast<int>(g.uniform(0, static_cast<unsigned>(menu.conditions - 1)));
    int veto = g.chance(0.5) ? 127 : static_cast<int>(g.uniform(0, static_cast<unsigned>(menu.conditions - 1)));
    uint32_t truth = g.chance(0.3) ? kFirstOnly : static_cast<uint32_t>(g.rng()());
    uint32_t prescale = menu.prescales.empty()
                            ? 256
                            : menu.prescales[g.uniform(0, static_cast<unsigned>(menu.prescales.size() - 1))];
    env.write_algo(a, cond, veto, truth, prescale);
    if (!g.chance(menu.masked)) mask |= 1ull << a;
  }
  env.write_mask(mask);
  return mask;
}

}  // namespace tb
