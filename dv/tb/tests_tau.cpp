#include "tests_tau.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

uint32_t model_word(const eul::calc::Tau& t) {
  if (!t.valid) return 0;
  return (1u << 31) | (t.iso ? 1u << 30 : 0u) | (static_cast<uint32_t>(t.eta) << 25) |
         (static_cast<uint32_t>(t.phi) << 20) | (t.et & 0x3FFFu);
}

std::string place(int row, int col) { return " at row " + std::to_string(row) + " column " + std::to_string(col); }

uint32_t record_tau(const RecordBeats& r, int entry) {
  uint64_t beat = r[24 + entry / 2];
  return static_cast<uint32_t>(entry % 2 ? beat >> 32 : beat);
}

void configure_taus(Env& env, unsigned seed_thr, unsigned iso_frac) {
  env.write_ok(EUL_SHADOW(EUL_BANK_TAU_SEED_THR), seed_thr);
  env.write_ok(EUL_SHADOW(EUL_BANK_TAU_ISO_FRAC), iso_frac);
}

// the count rule applied to the sorted list of the expected taus
bool tau_count(const std::vector<Truth>& sorted, unsigned thr, unsigned eta_min, unsigned eta_max, bool isolation,
               unsigned min_count, unsigned iso_frac) {
  unsigned count = 0;
  for (const Truth& t : sorted)
    if (t.et >= thr && static_cast<unsigned>(t.eta) >= eta_min && static_cast<unsigned>(t.eta) <= eta_max &&
        (!isolation || t.isolated(iso_frac)))
      ++count;
  return count >= min_count;
}

bool ties_in_full_list(const eul::calc::Lists& lists) {
  bool tie = false;
  for (int k = 0; k < eul::kSortedTaus; ++k) {
    if (!lists.tau[k].valid) return false;
    if (k && lists.tau[k].et == lists.tau[k - 1].et) tie = true;
  }
  return tie;
}

}  // namespace

uint32_t tau_word(const Truth& t, unsigned iso_frac) {
  return (1u << 31) | (t.isolated(iso_frac) ? 1u << 30 : 0u) | (static_cast<uint32_t>(t.eta) << 25) |
         (static_cast<uint32_t>(t.phi) << 20) | (t.et & 0x3FFFu);
}

bool calorimeter_whole(const eul::CrossingResult& x) {
  for (int c = 0; c < kCalLanes; ++c)
    if (!x.taking_part[c]) return false;
  return true;
}

void check_taus(Env& env, const eul::CrossingResult& x, const std::vector<Truth>& want, unsigned iso_frac) {
  uint64_t at = x.tag.index;
  size_t valid = 0;
  for (int i = 0; i < eul::kRows; ++i)
    for (int m = 0; m < eul::kTauSlots; ++m) {
      const eul::calc::Tau& t = x.taus[i][m];
      if (!t.valid) continue;
      ++valid;
      env.expect(t.eta == i && t.phi / 2 == m, at, "tau position in row " + std::to_string(i) + " slot " +
                 std::to_string(m), (static_cast<uint64_t>(i) << 8) | (2 * m), (static_cast<uint64_t>(t.eta) << 8) | t.phi);
    }
  for (const Truth& w : want) {
    const eul::calc::Tau& t = x.taus[w.eta][w.phi / 2];
    std::string where = place(w.eta, w.phi);
    if (!t.valid || t.phi != w.phi) {
      env.error(at, "tau" + where + " (generator truth)", w.phi, t.valid ? t.phi : 0xFFu);
      continue;
    }
    env.expect(t.et == w.et, at, "tau T" + where + " (generator truth)", w.et, t.et);
    env.expect(t.iso == w.isolated(iso_frac), at, "tau isolation" + where + " (generator truth)",
               w.isolated(iso_frac), t.iso);
  }
  env.expect(valid == want.size(), at, "taus in the rows (generator truth)", want.size(), valid);

  std::vector<Truth> list = sorted_taus(want);
  for (int k = 0; k < eul::kSortedTaus; ++k) {
    uint32_t expected = k < static_cast<int>(list.size()) ? tau_word(list[k], iso_frac) : 0;
    uint32_t got = model_word(x.lists.tau[k]);
    env.expect(got == expected, at, "sorted tau " + std::to_string(k) + " (generator truth)", expected, got);
  }
}

void check_placed(Env& env, const eul::CrossingResult& x, const Event& ev, unsigned seed_thr) {
  std::set<std::pair<int, int>> marked, found;
  for (const Truth& t : tau_truth(ev, seed_thr)) marked.insert({t.eta, t.phi});
  for (const Truth& t : find_taus(ev, seed_thr)) found.insert({t.eta, t.phi});
  for (auto& p : found)
    if (!marked.count(p)) env.error(x.tag.index, "tau seed" + place(p.first, p.second) + " not placed by the generator", 0, 1);
  for (auto& p : marked)
    if (!found.count(p)) env.error(x.tag.index, "placed tau" + place(p.first, p.second) + " not a seed of the grid", 1, 0);
}

void check_tau_record(Env& env, const RecordBeats& r, uint64_t n, const std::vector<Truth>& want, unsigned iso_frac) {
  std::vector<Truth> list = sorted_taus(want);
  for (int k = 0; k < eul::kSortedTaus; ++k) {
    uint32_t expected = k < static_cast<int>(list.size()) ? tau_word(list[k], iso_frac) : 0;
    uint32_t got = record_tau(r, k);
    env.expect(got == expected, n, "record tau " + std::to_string(k) + " (generator truth)", expected, got);
  }
}

// random tau showers over 10% pile-up, against the generator's truth
void test_tau_showers(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  // pile-up alone puts at most 32 in a super-tower, so every seed above the threshold is a placed one
  const unsigned seed_thr = g.uniform(40, 90);
  const unsigned iso_frac = 8 * g.uniform(1, 5);
  env.generator = [&](Event& ev, uint64_t) {
    g.pileup(ev, 0.10, 8, 5);
    tau_showers(env, ev, static_cast<int>(g.uniform(1, 10)), seed_thr - 30, 450);
    settle_taus(ev);
  };
  env.start([&] {
    configure_taus(env, seed_thr, iso_frac);
    // one crossing in three, and one in five of those with two isolated taus
    env.write_cond(0, 3);
    env.write_cond(1, cond_count(tau, 0, 0, 9, 1, 2));
    env.write_algo(0, {0, 0, 0, 0}, 127, kFirstOnly, 3 * 256);
    env.write_algo(1, {1, 1, 1, 1}, 127, kFirstOnly, 5 * 256);
    env.write_mask(3);
  });

  std::set<uint64_t> whole;
  int checked = 0, skipped = 0, isolated = 0, not_isolated = 0, seam = 0, edge_rows = 0, full = 0;
  int cond_true = 0, cond_false = 0, records = 0;
  uint64_t occupied = 0, towers = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    if (!ev || !x.tag.trig_en) return;
    if (!calorimeter_whole(x)) {
      ++skipped;
      return;
    }
    uint64_t n = env.grid_index(x.tag.start);
    whole.insert(n);
    check_placed(env, x, *ev, seed_thr);
    std::vector<Truth> want = tau_truth(*ev, seed_thr);
    check_taus(env, x, want, iso_frac);
    ++checked;
    for (const Truth& t : want) {
      ++(t.isolated(iso_frac) ? isolated : not_isolated);
      if (t.phi == 0 || t.phi == kStColumns - 1) ++seam;
      if (t.eta == 0 || t.eta == kStRows - 1) ++edge_rows;
    }
    if (want.size() >= 8) ++full;
    ++(x.cond[1] ? cond_true : cond_false);
    for (int r = 0; r < kRings; ++r) occupied += x.cal.occ[r];
    towers += kRings * kColumns;
  };
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    const Event* ev = env.event(n);
    if (!ev || !whole.count(n)) return;
    check_tau_record(env, r, n, tau_truth(*ev, seed_thr), iso_frac);
    ++records;
  };
  env.run_crossings(300);
  env.finish();

  double occupancy = towers ? static_cast<double>(occupied) / towers : 0;
  std::printf("seed threshold %u, isolation %u/64: %d crossings, %d isolated and %d non-isolated taus, %d at the "
              "seam, %d in rows 0 and 9, %d full lists, occupancy %.3f, %d records\n",
              seed_thr, iso_frac, checked, isolated, not_isolated, seam, edge_rows, full, occupancy, records);
  env.expect(skipped == 0, 0, "crossings with a calorimeter lane taking no part", 0, skipped);
  env.expect(checked >= 250, 0, "crossings checked against the generator", 250, checked);
  env.expect(isolated >= 50 && not_isolated >= 50, 0, "isolated and non-isolated taus", 50,
             std::min(isolated, not_isolated));
  env.expect(seam >= 20, 0, "taus seeded at column 31 or 0", 20, seam);
  env.expect(edge_rows >= 20, 0, "taus seeded in rows 0 and 9", 20, edge_rows);
  env.expect(cond_true >= 5 && cond_false >= 5, 0, "crossings with the two-tau condition true and false", 5,
             std::min(cond_true, cond_false));
  env.expect(records >= 80, 0, "records checked against the generator", 80, records);
  env.expect(occupancy >= 0.09, 0, "occupancy per mille", 90, static_cast<uint64_t>(occupancy * 1000));
}

// directed cases, in every fourth crossing so that every one is accepted and recorded
void test_tau_corners(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const unsigned seed_thr = g.uniform(40, 60);
  const unsigned iso_frac = g.uniform(8, 40);
  const int kinds = 8;
  const char* names[kinds] = {"seam", "rows 0 and 9", "row boundary", "one apart", "more than eight equal",
                              "tau and e/gamma", "threshold", "pile-up"};
  struct Case {
    int kind = -1;
    std::vector<std::tuple<int, int, unsigned>> seeds;   // row, column and T by construction, T 0 from the grid
    std::vector<std::pair<int, int>> egamma;             // ring and column
    std::vector<std::tuple<int, int, bool>> isolation;   // row, column and flag by construction
  };
  std::map<uint64_t, Case> cases;

  env.generator = [&](Event& ev, uint64_t n) {
    if (n % 4) return;
    Case k;
    k.kind = static_cast<int>((n / 4) % kinds);
    auto put = [&](int row, int col, unsigned et) {
      g.st_deposit(ev, row, col, et);
      g.mark_tau(ev, row, col);
    };
    auto seed = [&](int row, int col, unsigned t) { k.seeds.push_back({row, (col + kStColumns) % kStColumns, t}); };
    int row = static_cast<int>(g.uniform(0, kStRows - 1)), col = static_cast<int>(g.uniform(0, kStColumns - 1));
    unsigned v = g.uniform(seed_thr + 1, 300);
    switch (k.kind) {
      case 0: {
        // equal neighbours across the seam: column 31 is the earlier one
        put(row, 31, v);
        put(row, 0, v);
        seed(row, 31, 2 * v);
        int other = (row + 5) % kStRows;
        put(other, 31, v - 1);
        put(other, 0, v);
        seed(other, 0, 2 * v - 1);
        break;
      }
      case 1:
        g.tau(ev, g.random_tau(0, col, v, g.chance(0.5)));
        g.tau(ev, g.random_tau(kStRows - 1, col + 16, g.uniform(seed_thr + 1, 300), g.chance(0.5)));
        seed(0, col, 0);
        seed(kStRows - 1, col + 16, 0);
        break;
      case 2: {
        // equal seeds one above the other and on both diagonals: the lower row wins
        int r = static_cast<int>(g.uniform(0, kStRows - 2));
        put(r, col, v);
        put(r + 1, col, v);
        seed(r, col, 2 * v);
        r = static_cast<int>(g.uniform(0, kStRows - 2));
        put(r, col + 8, v);
        put(r + 1, col + 9, v);
        seed(r, col + 8, v);
        r = static_cast<int>(g.uniform(0, kStRows - 2));
        put(r, col + 16, v);
        put(r + 1, col + 15, v);
        seed(r, col + 16, v);
        break;
      }
      case 3: {
        // columns j and j + 2, then rows i and i + 2, with a smaller super-tower or nothing between
        int j = g.chance(0.5) ? 30 + static_cast<int>(g.uniform(0, 1)) : col;
        unsigned b = g.chance(0.5) ? v : g.uniform(seed_thr + 1, 300);
        unsigned mid = g.chance(0.5) ? 0 : g.uniform(1, std::min(v, b) - 1);
        put(row, j, v);
        put(row, j + 2, b);
        g.st_deposit(ev, row, j + 1, mid);
        seed(row, j, v + mid);
        seed(row, j + 2, b + mid);
        int r = static_cast<int>(g.uniform(0, kStRows - 3));
        put(r, j + 16, v);
        put(r + 2, j + 16, b);
        g.st_deposit(ev, r + 1, j + 16, mid);
        seed(r, j + 16, v + mid);
        seed(r + 2, j + 16, b + mid);
        break;
      }
      case 4: {
        // nine to sixteen taus, none touching another, all equal but up to two
        std::vector<std::pair<int, int>> used;
        int want = static_cast<int>(g.uniform(9, 16)), larger = static_cast<int>(g.uniform(0, 2));
        for (int tries = 0; tries < 2000 && static_cast<int>(used.size()) < want; ++tries) {
          int r = static_cast<int>(g.uniform(0, kStRows - 1)), c = static_cast<int>(g.uniform(0, kStColumns - 1));
          bool apart = true;
          for (auto [ur, uc] : used) {
            int dc = std::abs(uc - c);
            dc = std::min(dc, kStColumns - dc);
            if (std::abs(ur - r) < 2 && dc < 2) apart = false;
          }
          if (!apart) continue;
          unsigned et = static_cast<int>(used.size()) < larger ? v + 10 : v;
          used.push_back({r, c});
          put(r, c, et);
          seed(r, c, et);
        }
        break;
      }
      case 5: {
        // photons: the seed tower holds 70% of the shower, so its super-tower seeds a tau too
        int ring = static_cast<int>(g.uniform(0, kRings - 1)), column = static_cast<int>(g.uniform(0, kColumns - 1));
        for (int i = 0; i < 2; ++i) {
          int r = i ? static_cast<int>(g.uniform(0, kRings - 1)) : ring, c = (column + 32 * i) % kColumns;
          g.shower(ev, r, c, g.uniform(150, 300), false);
          g.mark_tau(ev, r / 2, c / 2);
          seed(r / 2, c / 2, 0);
          k.egamma.push_back({r, c});
        }
        break;
      }
      case 6: {
        // a super-tower at the threshold is no seed, one above it is
        int other = (row + 5) % kStRows;
        put(row, col, seed_thr);
        put(other, col + 16, seed_thr + 1);
        seed(other, col + 16, seed_thr + 1);
        // T of 128 with one diagonal neighbour: 64 * I equals iso_frac * T, then exceeds it by 64
        for (int i = 0; i < 2; ++i) {
          int r = i ? other : row, c = col + 8 + 16 * i;
          put(r, c, 128);
          g.st_deposit(ev, r < kStRows - 1 ? r + 1 : r - 1, c + 1, 2 * iso_frac + i);
          seed(r, c, 128);
          k.isolation.push_back({r, (c + kStColumns) % kStColumns, i == 0});
        }
        break;
      }
      default:
        g.pileup(ev, 0.10, 8, 5);
        tau_showers(env, ev, static_cast<int>(g.uniform(4, 10)), seed_thr - 20, 450);
        break;
    }
    settle_taus(ev);
    cases[n] = k;
  };

  env.start([&] {
    configure_taus(env, seed_thr, iso_frac);
    env.write_cond(1, cond_count(tau, 1, 0, 9, 0, 1));
    env.write_algo(0, {1, 1, 1, 1}, 127, kFirstOnly, 256);
    env.write_mask(1);
  });

  std::set<uint64_t> whole;
  int checked[kinds] = {}, recorded[kinds] = {};
  int skipped = 0, isolated = 0, not_isolated = 0, seam = 0, full_ties = 0, cond_true = 0, egamma = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    if (!ev || !x.tag.trig_en) return;
    if (!calorimeter_whole(x)) {
      ++skipped;
      return;
    }
    uint64_t n = env.grid_index(x.tag.start);
    uint64_t at = x.tag.index;
    whole.insert(n);
    check_placed(env, x, *ev, seed_thr);
    std::vector<Truth> want = tau_truth(*ev, seed_thr);
    check_taus(env, x, want, iso_frac);
    if (x.cond[1]) ++cond_true;
    if (ties_in_full_list(x.lists)) ++full_ties;
    for (const Truth& t : want) {
      ++(t.isolated(iso_frac) ? isolated : not_isolated);
      if (t.phi == 0 || t.phi == kStColumns - 1) ++seam;
    }
    auto it = cases.find(n);
    if (it == cases.end()) {
      env.expect(want.empty(), at, "taus in an empty crossing", 0, want.size());
      return;
    }
    const Case& k = it->second;
    ++checked[k.kind];
    std::string what = std::string(" (") + names[k.kind] + ")";
    if (k.kind != 7) {
      // the truth from the grid against the construction
      env.expect(want.size() == k.seeds.size(), at, "taus" + what, k.seeds.size(), want.size());
      for (auto [row, col, et] : k.seeds) {
        auto found = std::find_if(want.begin(), want.end(), [&](const Truth& t) { return t.eta == row && t.phi == col; });
        if (found == want.end()) {
          env.error(at, "tau" + place(row, col) + what, 1, 0);
          continue;
        }
        if (et) env.expect(found->et == et, at, "tau T" + place(row, col) + what, et, found->et);
      }
    }
    for (auto [r, c, iso] : k.isolation) {
      const eul::calc::Tau& t = x.taus[r][c / 2];
      env.expect(t.valid && t.iso == iso, at, "tau isolation" + place(r, c) + what, iso, t.valid ? t.iso : 2);
    }
    for (auto [ring, column] : k.egamma) {
      const eul::calc::EgCand& e = x.egc[ring / 2][column / 2];
      bool hit = e.valid && e.eta == ring && e.phi == column;
      env.expect(hit, at, "e/gamma candidate" + place(ring, column) + what, 1, hit);
      egamma += hit;
    }
  };
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    const Event* ev = env.event(n);
    auto it = cases.find(n);
    if (!ev || !whole.count(n) || it == cases.end()) return;
    check_tau_record(env, r, n, tau_truth(*ev, seed_thr), iso_frac);
    ++recorded[it->second.kind];
  };
  env.run_crossings(480);
  env.finish();

  for (int k = 0; k < kinds; ++k) {
    std::printf("%s: %d crossings, %d records\n", names[k], checked[k], recorded[k]);
    env.expect(checked[k] >= 12, 0, std::string("crossings of ") + names[k], 12, checked[k]);
    // pile-up crossings may hold no tau above the threshold, and then nothing is accepted
    if (k != 7) env.expect(recorded[k] >= 12, 0, std::string("records of ") + names[k], 12, recorded[k]);
  }
  std::printf("%d isolated, %d non-isolated, %d at the seam, %d full lists with ties\n", isolated, not_isolated, seam,
              full_ties);
  env.expect(skipped == 0, 0, "crossings with a calorimeter lane taking no part", 0, skipped);
  env.expect(isolated >= 20 && not_isolated >= 20, 0, "isolated and non-isolated taus", 20,
             std::min(isolated, not_isolated));
  env.expect(seam >= 20, 0, "taus seeded at column 31 or 0", 20, seam);
  env.expect(full_ties >= 12, 0, "full sorted lists with equal ETs", 12, full_ties);
  env.expect(cond_true >= 50, 0, "crossings with the tau condition true", 50, cond_true);
  env.expect(egamma >= 24, 0, "e/gamma candidates from tau showers", 24, egamma);
}

// tau conditions, and pair, sum and reserved conditions that carry the new list bits
void test_tau_menus(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const unsigned seed_thr = g.uniform(40, 60);
  const unsigned iso_frac = 8 * g.uniform(2, 4);
  const unsigned teq = g.uniform(150, 250);
  const unsigned window = g.uniform(1, 8);
  const unsigned et_sum_thr = 1000;

  env.generator = [&](Event& ev, uint64_t n) {
    if (n % 4 == 0) {
      // a clean tau with T one below, at or one above teq; diagonal neighbours leave T at the seed
      const int rows[4] = {0, kStRows - 1, static_cast<int>(window), static_cast<int>(g.uniform(0, kStRows - 1))};
      TauShower s;
      s.row = rows[g.uniform(0, 3)];
      s.col = static_cast<int>(g.uniform(0, kStColumns - 1));
      s.et = teq - 1 + g.uniform(0, 2);
      if (g.chance(0.5)) {
        s.ring = (1u << 0) | (1u << 2) | (1u << 5) | (1u << 7);
        s.ring_et = s.et / 2;
      }
      g.tau(ev, s);
      if (g.chance(0.3)) {
        TauShower second;
        second.row = (s.row + 5) % kStRows;
        second.col = (s.col + 16) % kStColumns;
        second.et = g.uniform(seed_thr + 1, teq - 2);
        g.tau(ev, second);
      }
    } else {
      g.pileup(ev, 0.10, 8, 5);
      tau_showers(env, ev, static_cast<int>(g.uniform(0, 6)), 40, 400);
      for (int i = static_cast<int>(g.uniform(0, 2)); i > 0; --i)
        g.shower(ev, static_cast<int>(g.uniform(0, kRings - 1)), static_cast<int>(g.uniform(0, kColumns - 1)),
                 g.uniform(30, 150), false);
    }
    settle_taus(ev);
  };

  struct TauCond {
    int index;
    unsigned thr, eta_min, eta_max, select, min_count;
    uint64_t extra;
    std::string name;
  };
  const uint64_t list_b_tau = 1ull << 53;
  const std::vector<TauCond> counts = {
      {1, teq, 0, 9, 1, 1, 0, "isolated tau at teq"},
      {2, teq, 0, 9, 0, 1, 0, "tau at teq"},
      {3, 1, 0, 0, 0, 1, 0, "tau in row 0"},
      {4, 1, 9, 9, 0, 1, 0, "tau in row 9"},
      {5, 1, window, window, 0, 1, 0, "tau in row " + std::to_string(window)},
      {6, teq, 0, 9, 0xFE, 1, 0, "tau at teq, unused selection bits set"},
      {7, teq, 0, 9, 0, 1, list_b_tau, "tau at teq, list B coding tau"},
      {8, 0, 0, 9, 1, 2, 0, "two isolated taus"},
      {9, 1, 1, 8, 0, 1, 0, "tau in rows 1 to 8"},
  };
  PairLeg any_tau{tau, 0, 0, 127, 0xFF}, any_eg{egamma, 0, 0, 127, 0xFF}, any_jet{jet, 0, 0, 127, 0xFF};
  // the pairs naming taus are false; each has a twin that reads the list as its low two bits would
  struct Twin {
    int index, twin;
    std::string name;
  };
  const std::vector<Twin> never = {{10, 12, "pair tau, e/gamma"}, {11, 12, "pair e/gamma, tau"},
                                   {13, 12, "pair tau, tau"},     {14, 15, "pair tau, jet"},
                                   {18, 19, "count of reserved list 5"}};

  env.start([&] {
    configure_taus(env, seed_thr, iso_frac);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_ET_THR(0)), et_sum_thr);
    for (auto& c : counts)
      env.write_cond(c.index, cond_count(tau, c.thr, c.eta_min, c.eta_max, c.select, c.min_count) | c.extra);
    PairWindows open;
    env.write_cond(10, cond_pair(any_tau, any_eg, open));
    env.write_cond(11, cond_pair(any_eg, any_tau, open));
    env.write_cond(12, cond_pair(any_eg, any_eg, open));
    env.write_cond(13, cond_pair(any_tau, any_tau, open));
    env.write_cond(14, cond_pair(any_tau, any_jet, open));
    env.write_cond(15, cond_pair(any_eg, any_jet, open));
    env.write_cond(16, cond_sum(0) | (1ull << 52));
    env.write_cond(17, cond_sum(0));
    env.write_cond(18, cond_count(5, 0, 0, 127, 0xFF, 1));
    env.write_cond(19, cond_count(jet, 0, 0, 9, 0, 1));
    uint64_t mask = 0;
    for (int a = 1; a <= 19; ++a) {
      env.write_algo(a, {a, a, a, a}, 127, kFirstOnly, 256);
      mask |= 1ull << a;
    }
    env.write_mask(mask);
  });

  std::map<int, int> true_seen, false_seen;
  std::set<uint64_t> whole;
  int checked = 0, skipped = 0, at_teq = 0, below_teq = 0, records = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    if (!ev || !x.tag.trig_en) return;
    if (!calorimeter_whole(x)) {
      ++skipped;
      return;
    }
    uint64_t at = x.tag.index;
    whole.insert(env.grid_index(x.tag.start));
    ++checked;
    for (int c = 1; c <= 19; ++c) ++(x.cond[c] ? true_seen[c] : false_seen[c]);
    std::vector<Truth> want = find_taus(*ev, seed_thr);
    check_taus(env, x, want, iso_frac);
    std::vector<Truth> sorted = sorted_taus(want);
    for (auto& c : counts) {
      bool expected = tau_count(sorted, c.thr, c.eta_min, c.eta_max, c.select & 1u, c.min_count, iso_frac);
      env.expect(x.cond[c.index] == expected, at, "condition " + std::to_string(c.index) + ", " + c.name +
                 " (generator truth)", expected, x.cond[c.index]);
    }
    if (!sorted.empty() && sorted[0].et == teq) ++at_teq;
    if (!sorted.empty() && sorted[0].et == teq - 1) ++below_teq;
    for (auto& t : never)
      env.expect(!x.cond[t.index], at, "condition " + std::to_string(t.index) + ", " + t.name, 0, 1);
    env.expect(x.cond[16] == x.cond[17], at, "sum condition with bit 52 set against the one without", x.cond[17],
               x.cond[16]);
  };
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    const Event* ev = env.event(n);
    if (!ev || !whole.count(n)) return;
    check_tau_record(env, r, n, find_taus(*ev, seed_thr), iso_frac);
    ++records;
  };
  env.run_crossings(400);
  env.finish();

  env.expect(skipped == 0, 0, "crossings with a calorimeter lane taking no part", 0, skipped);
  env.expect(checked >= 350, 0, "crossings checked", 350, checked);
  env.expect(records >= 80, 0, "records checked against the generator", 80, records);
  env.expect(at_teq >= 10 && below_teq >= 10, 0, "crossings led by a tau at teq and one below", 10,
             std::min(at_teq, below_teq));
  for (auto& c : counts) {
    std::printf("condition %d, %s: true %d, false %d\n", c.index, c.name.c_str(), true_seen[c.index],
                false_seen[c.index]);
    env.expect(true_seen[c.index] >= 5 && false_seen[c.index] >= 5, 0,
               "crossings with condition " + std::to_string(c.index) + " (" + c.name + ") true and false", 5,
               std::min(true_seen[c.index], false_seen[c.index]));
  }
  env.expect(true_seen[17] >= 5 && false_seen[17] >= 5, 0, "crossings with the sum condition true and false", 5,
             std::min(true_seen[17], false_seen[17]));
  for (auto& t : never)
    env.expect(true_seen[t.twin] >= 5, 0, "crossings with condition " + std::to_string(t.twin) + ", the twin of " +
               t.name + ", true", 5, true_seen[t.twin]);
}

}  // namespace tb
