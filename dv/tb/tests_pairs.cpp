#include <algorithm>
#include <cmath>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

// pair tables of the harness, from long double series, apart from the model's
struct PairTables {
  int64_t ch[128];
  int64_t cs[129];
  PairTables() {
    const long double pi = 3.141592653589793238462643383279502884L;
    for (int d = 0; d < 128; ++d) {
      long double x = 0.025L * d, term = 1, sum = 0;
      for (int k = 0; k < 40; ++k) {
        sum += term;
        term *= x * x / ((2 * k + 1) * (2 * k + 2));
      }
      ch[d] = static_cast<int64_t>(std::floor(1024 * sum + 0.5L));
    }
    for (int q = 0; q <= 128; ++q) {
      long double x = 2 * pi * q / 256, term = 1, sum = 0;
      for (int k = 0; k < 60; ++k) {
        sum += term;
        term *= -x * x / ((2 * k + 1) * (2 * k + 2));
      }
      long double v = 1024 * sum;
      cs[q] = v < 0 ? -static_cast<int64_t>(std::floor(-v + 0.5L)) : static_cast<int64_t>(std::floor(v + 0.5L));
    }
  }
  uint32_t m2(uint64_t e1, uint64_t e2, int deta, int dphi) const {
    uint64_t v = e1 * e2 * static_cast<uint64_t>(ch[deta] - cs[dphi]) / 512;
    return v > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(v);
  }
};

const PairTables& tables() {
  static const PairTables t;
  return t;
}

double exact_m2(double e1, double e2, int deta, int dphi) {
  const double pi = std::acos(-1.0);
  return 2.0 * e1 * e2 * (std::cosh(0.025 * deta) - std::cos(2.0 * pi * dphi / 256.0));
}

struct Obj {
  int list = 0;
  unsigned et = 0, eta = 0, y = 0, p = 0, cat = 0, quality = 0;
  bool trk_iso = false;
  int order = 0;   // input order of the sorter
};

struct CondSpec {
  PairLeg a, b;
  PairWindows w;
  std::string name;
};

bool leg_ok(const Obj& o, const PairLeg& leg) {
  if (static_cast<unsigned>(o.list) != leg.list || o.et < leg.thr || o.eta < leg.eta_min || o.eta > leg.eta_max)
    return false;
  if (o.list == egamma) return ((leg.select >> o.cat) & 1u) && (o.trk_iso || !((leg.select >> 3) & 1u));
  if (o.list == muon) return o.quality >= (leg.select & 15u) && !((leg.select >> 4) & 1u);
  return true;
}

int deta_of(const Obj& x, const Obj& y) { return std::abs(static_cast<int>(x.y) - static_cast<int>(y.y)); }
int dphi_of(const Obj& x, const Obj& y) {
  int d = (static_cast<int>(x.p) - static_cast<int>(y.p) + 256) % 256;
  return std::min(d, 256 - d);
}

// separations seen between two objects that pass the legs, for the boundary coverage
struct Seen {
  std::set<int> deta, dphi;
  std::set<uint32_t> m2;
  int pass = 0, fail = 0;
};

bool eval_pair(const CondSpec& c, const std::vector<Obj> (&lead)[3], Seen& seen, Env& env, uint64_t crossing) {
  bool result = false;
  const auto& la = lead[c.a.list];
  const auto& lb = lead[c.b.list];
  bool same = c.a.list == c.b.list;
  for (size_t i = 0; i < la.size(); ++i)
    for (size_t k = 0; k < lb.size(); ++k) {
      if (same && k <= i) continue;
      const Obj& x = la[i];
      const Obj& y = lb[k];
      bool legs = (leg_ok(x, c.a) && leg_ok(y, c.b)) || (same && leg_ok(y, c.a) && leg_ok(x, c.b));
      if (!legs) continue;
      int deta = deta_of(x, y), dphi = dphi_of(x, y);
      uint32_t m2 = tables().m2(x.et, y.et, deta, dphi);
      double exact = exact_m2(x.et, y.et, deta, dphi);
      double bound = static_cast<double>(x.et) * y.et / 512.0 + 1.0;
      if (m2 != 0xFFFFFFFFu)
        env.expect(std::fabs(m2 - exact) <= bound, crossing, "harness M2 within E1*E2/512 + 1 of double precision",
                   static_cast<uint64_t>(exact), m2);
      seen.deta.insert(deta);
      seen.dphi.insert(dphi);
      seen.m2.insert(m2);
      bool in = true;
      if (c.w.deta && (deta < static_cast<int>(c.w.deta_min) || deta > static_cast<int>(c.w.deta_max))) in = false;
      if (c.w.dphi && (dphi < static_cast<int>(c.w.dphi_min) || dphi > static_cast<int>(c.w.dphi_max))) in = false;
      if (c.w.m2 && (m2 < c.w.m2_min || m2 > c.w.m2_max)) in = false;
      if (in) result = true;
    }
  ++(result ? seen.pass : seen.fail);
  return result;
}

// the leading four of each list from the harness's own towers, jets and placed muons
void leading(const Event& ev, const BankCfg& cfg, std::vector<Obj> (&lead)[3]) {
  std::array<bool, kCalLanes> on;
  on.fill(true);
  Towers towers = make_towers(ev, cfg, on);
  std::vector<Obj> eg, jets, mus;
  for (auto& o : brute_egamma(towers, cfg)) {
    Obj x;
    x.list = egamma;
    x.et = o.et;
    x.eta = static_cast<unsigned>(o.ring);
    x.y = 4u * static_cast<unsigned>(o.ring) + 2;
    x.p = 4u * static_cast<unsigned>(o.col) + 2;
    x.order = (o.ring / 2) * 32 + o.col / 2;
    // no tracks are placed, so the isolation sum is 0 and every entry is track-isolated
    x.trk_iso = true;
    eg.push_back(x);
  }
  for (auto& o : brute_jets(towers, cfg)) {
    Obj x;
    x.list = jet;
    x.et = o.et;
    x.eta = static_cast<unsigned>(o.eta);
    x.y = 8u * static_cast<unsigned>(o.eta);
    x.p = (8u * static_cast<unsigned>(o.phi) + 8) % 256;
    x.order = o.eta * 16 + o.phi / 2;
    jets.push_back(x);
  }
  for (int i = 0; i < kMuons; ++i) {
    const Muon& m = ev.muons[i];
    if (!m.valid) continue;
    Obj x;
    x.list = muon;
    x.et = m.pt;
    x.eta = m.eta;
    x.y = m.eta;
    x.p = m.phi;
    x.quality = m.quality;
    x.order = i;
    mus.push_back(x);
  }
  std::vector<Obj>* lists[3] = {&eg, &jets, &mus};
  for (int l = 0; l < 3; ++l) {
    auto& v = *lists[l];
    std::sort(v.begin(), v.end(), [](const Obj& a, const Obj& b) {
      return a.et != b.et ? a.et > b.et : a.order < b.order;
    });
    if (v.size() > 4) v.resize(4);
    lead[l] = v;
  }
}

// placement
void put_eg(Event& ev, int ring, int col, unsigned code) {
  ev.em[ring][(col + kColumns) % kColumns] = static_cast<uint8_t>(code);
}

void put_jet(Event& ev, int row, int stcol, unsigned code) {
  ev.had[2 * row][(2 * stcol) % kColumns] = static_cast<uint8_t>(code);
}

void put_muon(Event& ev, int index, unsigned eta, unsigned phi, unsigned pt, unsigned quality) {
  Muon& m = ev.muons[index];
  m.valid = true;
  m.eta = eta & 0x7F;
  m.phi = phi & 0xFF;
  m.pt = pt & 0x1FF;
  m.quality = quality & 0xF;
}

}  // namespace

void test_pairs(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const PairTables& t = tables();

  // e/gamma pair windows at the edges, and twins whose edges sit one inside
  std::vector<CondSpec> conds(18);
  PairLeg eg_any{egamma, 0, 0, 127, 0xFF}, mu_any{muon, 0, 0, 127, 0}, jet_big{jet, 100, 0, 127, 0};
  auto win = [](bool de, unsigned de_lo, unsigned de_hi, bool dp, unsigned dp_lo, unsigned dp_hi) {
    PairWindows w;
    w.deta = de, w.deta_min = de_lo, w.deta_max = de_hi;
    w.dphi = dp, w.dphi_min = dp_lo, w.dphi_max = dp_hi;
    return w;
  };
  conds[1] = {eg_any, eg_any, win(true, 8, 20, false, 0, 0), "eg/eg deta 8..20"};
  conds[2] = {eg_any, eg_any, win(true, 9, 19, false, 0, 0), "eg/eg deta 9..19"};
  conds[3] = {eg_any, eg_any, win(false, 0, 0, true, 12, 28), "eg/eg dphi 12..28"};
  conds[4] = {eg_any, eg_any, win(false, 0, 0, true, 13, 27), "eg/eg dphi 13..27"};
  conds[5] = {eg_any, mu_any, win(true, 5, 11, true, 3, 13), "eg/mu deta 5..11 dphi 3..13"};
  conds[6] = {eg_any, mu_any, PairWindows{}, "eg/mu M2"};
  conds[6].w.m2 = true, conds[6].w.m2_min = 3000, conds[6].w.m2_max = 9000;
  // e/gamma pairs on the grid reach the M2 edges only at chosen values
  const unsigned a1 = 40, a2 = 30, b1 = 60, b2 = 50;
  uint32_t m2_lo = t.m2(a1, a2, 12, 16), m2_hi = t.m2(b1, b2, 20, 24);
  env.expect(m2_lo + 2 < m2_hi, 0, "M2 window of the e/gamma pairs", m2_lo, m2_hi);
  conds[7] = {eg_any, eg_any, PairWindows{}, "eg/eg M2 at the pair values"};
  conds[7].w.m2 = true, conds[7].w.m2_min = m2_lo, conds[7].w.m2_max = m2_hi;
  conds[8] = conds[7];
  conds[8].name = "eg/eg M2 one inside";
  conds[8].w.m2_min = m2_lo + 1, conds[8].w.m2_max = m2_hi - 1;
  conds[9] = {PairLeg{egamma, 0, 0, 127, 0xFF}, jet_big, win(false, 0, 0, true, 14, 30), "eg/jet dphi 14..30"};
  conds[10] = {PairLeg{egamma, 0, 0, 127, 0xFF}, jet_big, win(false, 0, 0, true, 15, 29), "eg/jet dphi 15..29"};
  conds[11] = {jet_big, jet_big, win(true, 16, 32, false, 0, 0), "jet/jet deta 16..32"};
  conds[12] = {jet_big, jet_big, win(true, 17, 31, false, 0, 0), "jet/jet deta 17..31"};
  conds[13] = {mu_any, mu_any, win(true, 3, 6, false, 0, 0), "mu/mu deta 3..6"};
  conds[14] = {PairLeg{egamma, 40, 0, 127, 0xFF}, PairLeg{egamma, 10, 0, 9, 0xFF}, PairWindows{}, "eg legs"};
  conds[15] = {eg_any, eg_any, win(false, 0, 0, true, 0, 8), "eg/eg seam dphi 0..8"};
  conds[16] = {PairLeg{egamma, 0, 0, 127, 0xFF}, PairLeg{muon, 0, 0, 127, 5}, win(true, 0, 127, false, 0, 0),
               "eg/mu quality 5"};
  conds[17] = {eg_any, eg_any, win(true, 0, 0, true, 12, 12), "eg/eg same ring three columns apart"};

  env.generator = [&](Event& ev, uint64_t n) {
    int kind = static_cast<int>(n % 11);
    int r = static_cast<int>(g.uniform(0, 13)), c = static_cast<int>(g.uniform(0, 63));
    switch (kind) {
      case 0: {  // deta 4, 8, 20 or 24 with the columns apart
        const int rings[4] = {1, 2, 5, 6};
        int dr = rings[g.uniform(0, 3)];
        put_eg(ev, r, c, g.uniform(20, 60));
        put_eg(ev, r + dr, c + static_cast<int>(g.uniform(3, 20)), g.uniform(20, 60));
        break;
      }
      case 1: {  // dphi 8, 12, 28 or 32
        const int cols[4] = {2, 3, 7, 8};
        int dc = cols[g.uniform(0, 3)];
        put_eg(ev, r, c, g.uniform(20, 60));
        put_eg(ev, dc < 3 ? r + 3 : r + static_cast<int>(g.uniform(0, 5)), c + dc, g.uniform(20, 60));
        break;
      }
      case 2: {  // muon at deta 4, 5, 11, 12 and dphi 2, 3, 13, 14 from an e/gamma
        const int de[4] = {4, 5, 11, 12}, dp[4] = {2, 3, 13, 14};
        put_eg(ev, r + 2, c, g.uniform(20, 60));
        int y = 4 * (r + 2) + 2 + (g.chance(0.5) ? 1 : -1) * de[g.uniform(0, 3)];
        int p = 4 * c + 2 + (g.chance(0.5) ? 1 : -1) * dp[g.uniform(0, 3)];
        put_muon(ev, static_cast<int>(g.uniform(0, 15)), static_cast<unsigned>(y), static_cast<unsigned>(p + 256),
                 g.uniform(1, 511), g.uniform(0, 15));
        break;
      }
      case 3: {  // e/gamma and muon with M2 exactly at an edge or one outside
        const uint32_t target[4] = {2999, 3000, 9000, 9001};
        uint32_t want = target[g.uniform(0, 3)];
        for (int tries = 0; tries < 20000; ++tries) {
          unsigned code = g.uniform(9, 255);
          unsigned e1 = decode(code);
          int deta = static_cast<int>(g.uniform(0, 40)), dphi = static_cast<int>(g.uniform(0, 64));
          int64_t k = t.ch[deta] - t.cs[dphi];
          if (k <= 0) continue;
          uint64_t e2 = (512ull * want + e1 * k - 1) / (e1 * k);
          if (e2 < 1 || e2 > 511 || t.m2(e1, e2, deta, dphi) != want) continue;
          int ring = 10;
          put_eg(ev, ring, c, code);
          put_muon(ev, 5, static_cast<unsigned>(4 * ring + 2 + deta), static_cast<unsigned>(4 * c + 2 + dphi + 256),
                   static_cast<unsigned>(e2), 0);
          break;
        }
        break;
      }
      case 4: {  // e/gamma pairs at the two M2 edge values, or at random
        int which = static_cast<int>(g.uniform(0, 2));
        if (which == 0) {
          put_eg(ev, r, c, a1);
          put_eg(ev, r + 3, c + 4, a2);
        } else if (which == 1) {
          put_eg(ev, r, c, b1);
          put_eg(ev, r + 5, c + 6, b2);
        } else {
          put_eg(ev, r, c, g.uniform(9, 120));
          put_eg(ev, r + static_cast<int>(g.uniform(3, 6)), c + static_cast<int>(g.uniform(0, 8)), g.uniform(9, 120));
        }
        break;
      }
      case 5: {  // e/gamma against a jet at dphi 10, 14, 18, 26, 30 or 34
        const int dp[6] = {10, 14, 18, 26, 30, 34};
        int b = static_cast<int>(g.uniform(0, 31)), row = static_cast<int>(g.uniform(0, 2));
        put_jet(ev, row, b, g.uniform(100, 200));
        int d = dp[g.uniform(0, 5)];
        int col = g.chance(0.5) ? (8 * b + d - 2) / 4 : (8 * b - d - 2) / 4;
        put_eg(ev, 2 * row + 8 + static_cast<int>(g.uniform(0, 6)), col, g.uniform(20, 60));
        break;
      }
      case 6: {  // two jets at deta 8, 16, 24, 32 or 40
        const int rows[5] = {1, 2, 3, 4, 5};
        int dr = rows[g.uniform(0, 4)], row = static_cast<int>(g.uniform(0, static_cast<unsigned>(9 - dr)));
        int b = static_cast<int>(g.uniform(0, 31));
        put_jet(ev, row, b, g.uniform(100, 200));
        put_jet(ev, row + dr, b + 8 + static_cast<int>(g.uniform(0, 8)), g.uniform(100, 200));
        break;
      }
      case 7: {  // two muons of one lane at deta 2, 3, 6 or 7
        const int de[4] = {2, 3, 6, 7};
        unsigned y = g.uniform(10, 100), phi = g.uniform(0, 255);
        put_muon(ev, 0, y, phi, g.uniform(1, 511), g.uniform(0, 15));
        put_muon(ev, 1, y + de[g.uniform(0, 3)], phi + g.uniform(0, 40), g.uniform(1, 511), g.uniform(0, 15));
        break;
      }
      case 8: {  // across the phi seam: columns 63 and 0, or 62 and 1
        bool near = g.chance(0.5);
        put_eg(ev, r, near ? 63 : 62, g.uniform(20, 60));
        put_eg(ev, r + 3, near ? 0 : 1, g.uniform(20, 60));
        break;
      }
      case 9: {  // a fifth object that would pass, behind four leaders
        const int rings[4] = {0, 5, 10, 15};
        bool three = g.chance(0.3);
        for (int i = 0; i < (three ? 3 : 4); ++i) put_eg(ev, rings[i], 16 * i, 50 + i);
        put_eg(ev, 0, 3, 20);
        break;
      }
      default: {  // equal-ET leaders, the pair last or first in input order
        unsigned code = g.uniform(20, 60);
        bool pair_first = g.chance(0.5);
        const int rings[3] = {5, 9, 13};
        for (int i = 0; i < 3; ++i) put_eg(ev, rings[i], 20 * i + 5, code);
        int ring = pair_first ? 1 : 17;
        put_eg(ev, ring, 40, code);
        put_eg(ev, ring, 43, code);
        break;
      }
    }
    // a muon for the e/gamma and muon conditions, on lane 74, which is no neighbour of lane 72 and so
    // never removes a muon of case 7 as a duplicate
    if (kind != 2 && kind != 3 && g.chance(0.3))
      put_muon(ev, 8, g.uniform(0, 127), g.uniform(0, 255), g.uniform(1, 511), g.uniform(0, 15));
  };

  env.start([&] {
    env.write_cond(0, 3);
    uint64_t mask = 0;
    for (int k = 1; k < static_cast<int>(conds.size()); ++k) {
      env.write_cond(k, cond_pair(conds[k].a, conds[k].b, conds[k].w));
      env.write_algo(k, {k, k, k, k}, 127, kFirstOnly, 256);
      mask |= 1ull << k;
    }
    env.write_mask(mask);
  });

  std::vector<Seen> seen(conds.size());
  uint64_t checked = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    if (!ev || !x.tag.trig_en) return;
    const Xing* hx = env.xing_by_index(x.tag.index);
    if (!hx) return;
    std::vector<Obj> lead[3];
    leading(*ev, *hx->cfg, lead);
    ++checked;
    for (size_t k = 1; k < conds.size(); ++k) {
      bool want = eval_pair(conds[k], lead, seen[k], env, x.tag.index);
      env.expect(x.cond[k] == want, x.tag.index, "pair condition " + conds[k].name + " (harness)", want, x.cond[k]);
    }
  };

  env.run_crossings(1100);
  env.finish();

  env.expect(checked >= 1000, 0, "crossings checked against the harness", 1000, checked);
  for (size_t k = 1; k < conds.size(); ++k) {
    env.expect(seen[k].pass >= 5, 0, conds[k].name + " true in crossings", 5, seen[k].pass);
    env.expect(seen[k].fail >= 5, 0, conds[k].name + " false in crossings", 5, seen[k].fail);
  }
  // every window edge and the values one outside were placed
  auto reached = [&](int k, const std::set<int>& s, std::initializer_list<int> values, const char* what) {
    for (int v : values)
      env.expect(s.count(v) > 0, 0, conds[k].name + " " + what + " " + std::to_string(v) + " placed", 1, 0);
  };
  reached(1, seen[1].deta, {8, 20}, "deta");
  reached(2, seen[2].deta, {8, 20}, "deta");
  reached(3, seen[3].dphi, {12, 28}, "dphi");
  reached(4, seen[4].dphi, {12, 28}, "dphi");
  reached(5, seen[5].deta, {4, 5, 11, 12}, "deta");
  reached(5, seen[5].dphi, {2, 3, 13, 14}, "dphi");
  reached(9, seen[9].dphi, {14, 30}, "dphi");
  reached(11, seen[11].deta, {16, 32}, "deta");
  reached(12, seen[12].deta, {16, 32}, "deta");
  reached(13, seen[13].deta, {2, 3, 6, 7}, "deta");
  reached(15, seen[15].dphi, {4, 12}, "dphi");
  for (uint32_t v : {2999u, 3000u, 9000u, 9001u})
    env.expect(seen[6].m2.count(v) > 0, 0, "eg/mu M2 " + std::to_string(v) + " placed", 1, 0);
  for (uint32_t v : {m2_lo, m2_hi})
    env.expect(seen[7].m2.count(v) > 0, 0, "eg/eg M2 " + std::to_string(v) + " placed", 1, 0);
}

}  // namespace tb

namespace tb {

// random menus whose algorithms mix pair conditions with counts, sums, vetoes, truth tables and fractional
// prescales, under random traffic; the scoreboard compares every decision with the model
void test_pair_menus(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) {
    traffic(env, ev, 0.04);
    // extra objects so that the leading four are often full
    for (int i = static_cast<int>(g.uniform(0, 4)); i > 0; --i)
      g.shower(ev, static_cast<int>(g.uniform(0, kRings - 1)), static_cast<int>(g.uniform(0, kColumns - 1)),
               g.uniform(20, 150), g.chance(0.5));
    g.random_muons(ev, static_cast<int>(g.uniform(0, 6)));
  };
  auto random_leg = [&]() {
    PairLeg leg;
    leg.list = g.uniform(0, 2);
    leg.thr = g.chance(0.5) ? 0 : g.uniform(0, 80);
    leg.eta_min = g.chance(0.7) ? 0 : g.uniform(0, 10);
    leg.eta_max = g.chance(0.7) ? 127 : leg.eta_min + g.uniform(0, 60);
    leg.select = leg.list == muon ? g.uniform(0, 8) : (g.chance(0.7) ? 0xFF : g.uniform(1, 7));
    return leg;
  };
  const std::vector<uint32_t> prescales = {256, 1, 384, 512, 640, 1000, 256 * 5 + 3};
  env.start([&] {
    standard_thresholds(env);
    RandomMenu menu;
    menu.conditions = 40;
    menu.algorithms = 48;
    menu.prescales = prescales;
    menu.masked = 0.1;
    random_menu(env, menu);
    // pair conditions replace the upper half of the conditions the algorithms draw from
    for (int k = 20; k < 40; ++k) {
      PairWindows w;
      w.deta = g.chance(0.5), w.dphi = g.chance(0.5), w.m2 = g.chance(0.4);
      w.deta_min = g.uniform(0, 20), w.deta_max = w.deta_min + g.uniform(0, 60);
      w.dphi_min = g.uniform(0, 40), w.dphi_max = w.dphi_min + g.uniform(0, 100);
      w.m2_min = g.chance(0.5) ? 0 : g.uniform(0, 20000);
      w.m2_max = g.chance(0.3) ? 0xFFFFFFFFu : w.m2_min + g.uniform(0, 200000);
      env.write_cond(k, cond_pair(random_leg(), random_leg(), w));
    }
  });

  uint64_t pair_true = 0, pair_false = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event*) {
    if (!x.tag.trig_en) return;
    for (int k = 20; k < 40; ++k) ++(x.cond[k] ? pair_true : pair_false);
  };
  for (int part = 0; part < 3; ++part) {
    env.run_crossings(300);
    // a fresh draw of pair windows through a swap
    for (int k = 20; k < 40; k += 3) {
      PairWindows w;
      w.dphi = true, w.dphi_min = g.uniform(0, 20), w.dphi_max = w.dphi_min + g.uniform(10, 100);
      w.m2 = g.chance(0.5), w.m2_min = g.uniform(0, 5000), w.m2_max = w.m2_min + g.uniform(100, 100000);
      env.write_cond(k, cond_pair(random_leg(), random_leg(), w));
    }
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
  }
  env.run_crossings(100);
  env.finish();
  env.expect(pair_true >= 200 && pair_false >= 200, 0, "pair conditions seen true and false", 200,
             std::min(pair_true, pair_false));
}

}  // namespace tb
