#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

uint32_t field(unsigned value, uint32_t mask, unsigned shift) { return (value << shift) & mask; }

// one random set of TRK_* registers
struct TrkRegs {
  uint32_t window = 0, ratio = 0, vtx = 0, iso = 0;
};

// a tight draw has wide isolation windows and a small fraction, so that entries fail isolation
TrkRegs random_trk(Gen& g, bool tight) {
  TrkRegs r;
  r.window = field(g.uniform(0, 12), EUL_TRK_WINDOW_DETA_MASK, EUL_TRK_WINDOW_DETA_SHIFT) |
             field(g.uniform(0, 16), EUL_TRK_WINDOW_DPHI_MASK, EUL_TRK_WINDOW_DPHI_SHIFT) |
             field(g.chance(0.6) ? 0 : g.uniform(1, 3), EUL_TRK_WINDOW_QMIN_MASK, EUL_TRK_WINDOW_QMIN_SHIFT);
  r.ratio = field(g.uniform(0, 12), EUL_TRK_RATIO_LO_MASK, EUL_TRK_RATIO_LO_SHIFT) |
            field(g.uniform(16, 48), EUL_TRK_RATIO_HI_MASK, EUL_TRK_RATIO_HI_SHIFT);
  unsigned pt_max = g.chance(0.1) ? 0 : (g.chance(0.5) ? g.uniform(1, 64) : g.uniform(65, 1023));
  r.vtx = field(pt_max, EUL_TRK_VTX_PT_MAX_MASK, EUL_TRK_VTX_PT_MAX_SHIFT) |
          field(g.chance(0.5) ? 0 : g.uniform(1, 3), EUL_TRK_VTX_QMIN_MASK, EUL_TRK_VTX_QMIN_SHIFT) |
          field(g.chance(0.8) ? g.uniform(0, 4) : g.uniform(5, 31), EUL_TRK_VTX_DZ_MASK, EUL_TRK_VTX_DZ_SHIFT) |
          (g.chance(0.5) ? EUL_TRK_VTX_ASSOC_MATCH : 0u) | (g.chance(0.5) ? EUL_TRK_VTX_ASSOC_ISO : 0u);
  if (tight)
    r.iso = field(g.uniform(6, 16), EUL_TRK_ISO_DETA_MASK, EUL_TRK_ISO_DETA_SHIFT) |
            field(g.uniform(6, 20), EUL_TRK_ISO_DPHI_MASK, EUL_TRK_ISO_DPHI_SHIFT) |
            field(g.uniform(0, 1), EUL_TRK_ISO_QMIN_MASK, EUL_TRK_ISO_QMIN_SHIFT) |
            field(g.uniform(0, 16), EUL_TRK_ISO_FRAC_MASK, EUL_TRK_ISO_FRAC_SHIFT);
  else
    r.iso = field(g.uniform(0, 16), EUL_TRK_ISO_DETA_MASK, EUL_TRK_ISO_DETA_SHIFT) |
            field(g.uniform(0, 20), EUL_TRK_ISO_DPHI_MASK, EUL_TRK_ISO_DPHI_SHIFT) |
            field(g.chance(0.5) ? 0 : g.uniform(1, 3), EUL_TRK_ISO_QMIN_MASK, EUL_TRK_ISO_QMIN_SHIFT) |
            field(g.chance(0.8) ? g.uniform(0, 32) : g.uniform(0, 255), EUL_TRK_ISO_FRAC_MASK, EUL_TRK_ISO_FRAC_SHIFT);
  return r;
}

void write_trk_regs(Env& env, const TrkRegs& r) {
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_WINDOW), r.window);
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_RATIO), r.ratio);
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_VTX), r.vtx);
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_ISO), r.iso);
}

// the e/gamma conditions of the menu, each one algorithm; a count uses leg a
struct EgCond {
  int index;
  bool pair;
  PairLeg a, b;
  unsigned min_count;
  std::string name;
  bool never = false;

  eul::calc::CondWord word() const {
    return pair ? cond_pair(a, b, PairWindows{})
                : eul::calc::cond_word(cond_count(egamma, a.thr, a.eta_min, a.eta_max, a.select, min_count));
  }
};

std::vector<EgCond> egamma_menu(Gen& g) {
  auto leg = [](unsigned select, unsigned thr = 10, unsigned eta_min = 0, unsigned eta_max = 19) {
    return PairLeg{egamma, thr, eta_min, eta_max, select};
  };
  unsigned lo = g.uniform(0, 8);
  PairLeg none;
  std::vector<EgCond> c = {
      {1, false, leg(0x0F), none, 1, "count, any category, isolated"},
      {2, false, leg(0x07), none, 1, "count, any category (twin of 1)"},
      {3, false, leg(0x0A), none, 1, "count, good, isolated"},
      {4, false, leg(0x09), none, 1, "count, no-track, isolated"},
      {5, false, leg(0x0C), none, 1, "count, mismatch, isolated"},
      {6, false, leg(0x0F), none, 2, "count of two, isolated"},
      {7, false, leg(0x0F, g.uniform(20, 60), lo, lo + g.uniform(4, 11)), none, 1, "count in an eta window"},
      {8, false, leg(0xF8), none, 1, "count, isolation bit without a category", true},
      {9, true, leg(0x0F, 10, 0, 127), leg(0x0F, 10, 0, 127), 0, "pair, both legs isolated"},
      {10, true, leg(0x0F, 10, 0, 127), leg(0x07, 10, 0, 127), 0, "pair, leg A isolated"},
      {11, true, leg(0x07, 10, 0, 127), leg(0x0F, 10, 0, 127), 0, "pair, leg B isolated"},
      {12, true, leg(0x07, 10, 0, 127), leg(0x07, 10, 0, 127), 0, "pair, neither leg isolated"},
      {13, true, leg(0x0A, 10, 0, 127), PairLeg{muon, 0, 0, 127, 0}, 0, "pair, isolated electron and muon"},
  };
  return c;
}

// an object of the leading four, with the category and flag of the harness reference
struct Lead {
  unsigned list = egamma, et = 0, eta = 0, cat = 0, quality = 0;
  bool trk_iso = false;
};

bool leg_passes(const Lead& o, const PairLeg& leg) {
  if (o.list != leg.list || o.et < leg.thr || o.eta < leg.eta_min || o.eta > leg.eta_max) return false;
  if (o.list == muon) return o.quality >= (leg.select & 15u) && !((leg.select >> 4) & 1u);
  return ((leg.select >> o.cat) & 1u) && (o.trk_iso || !((leg.select >> 3) & 1u));
}

bool evaluate(const EgCond& c, const std::vector<Lead>& eg, const std::vector<Lead>& mu) {
  if (!c.pair) {
    unsigned n = 0;
    for (const Lead& o : eg) n += leg_passes(o, c.a);
    return n >= c.min_count;
  }
  const std::vector<Lead>& second = c.b.list == muon ? mu : eg;
  bool same = c.b.list == egamma;
  size_t first_count = std::min<size_t>(eg.size(), 4), second_count = std::min<size_t>(second.size(), 4);
  for (size_t i = 0; i < first_count; ++i)
    for (size_t k = 0; k < second_count; ++k) {
      if (same && k <= i) continue;
      if (leg_passes(eg[i], c.a) && leg_passes(second[k], c.b)) return true;
      if (same && leg_passes(second[k], c.a) && leg_passes(eg[i], c.b)) return true;
    }
  return false;
}

// showers at least six towers apart, electrons from the primary vertex or from pile-up;
// one crossing in eight has no shower, so that no e/gamma object passes
void vertex_traffic(Env& env, Event& ev, std::vector<std::pair<int, int>>& centres) {
  Gen& g = env.gen;
  g.pileup(ev, 0.03, 4);
  int showers = g.chance(0.125) ? 0 : static_cast<int>(g.uniform(1, 4));
  for (int i = 0; i < showers; ++i) {
    for (int tries = 0; tries < 50; ++tries) {
      int r = static_cast<int>(g.uniform(0, kRings - 1)), c = static_cast<int>(g.uniform(0, kColumns - 1));
      bool apart = true;
      for (auto [ur, uc] : centres) {
        int dc = std::abs(uc - c);
        dc = std::min(dc, kColumns - dc);
        if (std::abs(ur - r) < 6 && dc < 6) apart = false;
      }
      if (!apart) continue;
      centres.push_back({r, c});
      break;
    }
  }

  // a crossing in seven carries no tracks, so that no vertex is found
  int primary = kAnyZ0;
  if (!g.chance(1.0 / 7)) {
    VertexPlan plan;
    plan.primary = g.chance(0.9);
    plan.primary_tracks = static_cast<int>(g.uniform(2, 14));
    plan.primary_mean = g.uniform(10, 60);
    plan.pileup_vertices = static_cast<int>(g.uniform(0, 5));
    plan.pileup_tracks = static_cast<int>(g.uniform(1, 6));
    plan.pileup_mean = g.uniform(3, 20);
    plan.window_tracks = static_cast<int>(g.uniform(0, 6));
    plan.window_reach = g.uniform(4, 16);
    primary = g.vertices(ev, centres, plan);
  }
  for (auto [r, c] : centres) {
    bool electron = primary != kAnyZ0 && g.chance(0.6);
    int z0 = electron && g.chance(0.8) ? primary + static_cast<int>(g.uniform(0, 2)) - 1 : kAnyZ0;
    g.shower(ev, r, c, g.uniform(15, 150), electron, z0);
  }
  if (primary != kAnyZ0) g.random_muons(ev, static_cast<int>(g.uniform(0, 2)));
}

}  // namespace

// trk_vertex_iso: e/gamma showers among primary and pile-up vertices, random TRK_* settings in
// both banks and e/gamma conditions with and without selection bit 3
void test_trk_vertex_iso(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const std::vector<EgCond> conds = egamma_menu(g);

  env.generator = [&](Event& ev, uint64_t) {
    std::vector<std::pair<int, int>> centres;
    vertex_traffic(env, ev, centres);
  };

  env.start([&] {
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), 10);
    write_trk_regs(env, random_trk(g, true));
    uint64_t mask = 0;
    for (const EgCond& c : conds) {
      env.write_cond(c.index, c.word());
      env.write_algo(c.index, {c.index, c.index, c.index, c.index}, 127, kFirstOnly, 256);
      mask |= 1ull << c.index;
    }
    env.write_mask(mask);
  });

  // the model's vertex and every entry's category and flag against the harness's own reference
  uint64_t found = 0, not_found = 0, isolated = 0, not_isolated = 0, checked = 0;
  std::array<uint64_t, 3> category{};
  std::array<uint64_t, 2> bank_seen{};
  std::vector<std::array<uint64_t, 2>> cond_seen(conds.size());
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    const Xing* xing = env.xing_by_index(x.tag.index);
    if (!ev || !xing || !xing->cfg) return;
    const TrackSettings cfg = xing->cfg->trk();
    const Tracks tracks = tracks_seen(*ev, x.taking_part);
    const ZVertex v = find_vertex(tracks, cfg);
    const uint64_t at = x.tag.index;
    std::vector<Lead> eg, mu;
    env.expect(x.lists.vtx.found == v.found, at, "vertex found", v.found, x.lists.vtx.found);
    env.expect(x.lists.vtx.bin == v.bin, at, "vertex bin", v.bin, x.lists.vtx.bin);
    ++(x.lists.vtx.found ? found : not_found);
    for (int i = 0; i < eul::kSortedEg; ++i) {
      const auto& e = x.lists.eg[i];
      EgTrackMatch m = match_tracks(e.valid, e.eta, e.phi, e.et, tracks, v, cfg);
      std::string entry = "e/gamma entry " + std::to_string(i);
      env.expect(x.lists.cat[i] == m.cat, at, entry + " category", m.cat, x.lists.cat[i]);
      env.expect(x.lists.trk_iso[i] == m.trk_iso, at, entry + " track-isolated", m.trk_iso, x.lists.trk_iso[i]);
      if (!e.valid) continue;
      Lead o;
      o.et = e.et, o.eta = e.eta, o.cat = m.cat, o.trk_iso = m.trk_iso;
      eg.push_back(o);
      ++category[std::min<unsigned>(x.lists.cat[i], 2)];
      ++(x.lists.trk_iso[i] ? isolated : not_isolated);
    }
    ++checked;
    ++bank_seen[x.tag.bank & 1];
    if (!x.tag.trig_en) return;
    for (const auto& m : x.lists.mu) {
      if (!m.valid) continue;
      Lead o;
      o.list = muon, o.et = m.pt, o.eta = m.eta, o.quality = m.quality;
      mu.push_back(o);
    }
    for (size_t k = 0; k < conds.size(); ++k) {
      bool want = evaluate(conds[k], eg, mu);
      env.expect(x.cond[conds[k].index] == want, at,
                 "condition " + std::to_string(conds[k].index) + ", " + conds[k].name + " (harness)", want,
                 x.cond[conds[k].index]);
      ++cond_seen[k][x.cond[conds[k].index]];
    }
  };

  // a fresh draw of the registers in the shadow bank before each swap, so the banks differ
  for (int round = 0; round < 4; ++round) {
    env.run_crossings(90);
    write_trk_regs(env, random_trk(g, round % 2 == 1));
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
  }
  env.run_crossings(60);
  env.finish();

  std::printf("vertex found %llu, not found %llu; entries isolated %llu, not %llu; categories %llu %llu %llu\n",
              static_cast<unsigned long long>(found), static_cast<unsigned long long>(not_found),
              static_cast<unsigned long long>(isolated), static_cast<unsigned long long>(not_isolated),
              static_cast<unsigned long long>(category[0]), static_cast<unsigned long long>(category[1]),
              static_cast<unsigned long long>(category[2]));
  env.expect(checked >= 350, 0, "crossings checked", 350, checked);
  env.expect(found >= 30 && not_found >= 30, 0, "crossings with a vertex found and not found", 30,
             std::min(found, not_found));
  env.expect(isolated >= 50 && not_isolated >= 50, 0, "entries track-isolated and not", 50,
             std::min(isolated, not_isolated));
  env.expect(bank_seen[0] >= 100 && bank_seen[1] >= 100, 0, "crossings of each bank", 100,
             std::min(bank_seen[0], bank_seen[1]));
  for (size_t k = 0; k < conds.size(); ++k) {
    std::printf("condition %d, %s: true %llu, false %llu\n", conds[k].index, conds[k].name.c_str(),
                static_cast<unsigned long long>(cond_seen[k][1]), static_cast<unsigned long long>(cond_seen[k][0]));
    if (conds[k].never) {
      env.expect(cond_seen[k][1] == 0, 0, "crossings with condition " + std::to_string(conds[k].index) + " true", 0,
                 cond_seen[k][1]);
      continue;
    }
    env.expect(cond_seen[k][0] >= 5 && cond_seen[k][1] >= 5, 0,
               "crossings with condition " + std::to_string(conds[k].index) + " (" + conds[k].name +
                   ") true and false",
               5, std::min(cond_seen[k][0], cond_seen[k][1]));
  }
}

}  // namespace tb
