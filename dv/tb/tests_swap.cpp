#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"
#include "tests_tau.h"

namespace tb {

// shadow writes, table accesses and STATUS reads through the window in which the swap copy may end
void test_swap_window(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] {
    standard_thresholds(env);
    env.menu_accept_all();
  });
  int errors_seen = 0, passes_seen = 0;
  for (int round = 0; round < 6; ++round) {
    env.write_ok(EUL_SHADOW(EUL_BANK_JET_THR), 20 + round);
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    int phase = static_cast<int>(g.uniform(0, 9));
    uint64_t marker = env.next_grid(env.now() + 20, phase);
    env.orbit_pulse(marker, 1);
    // the marker crossing starts at the first crossing start at or after the marker edge
    uint64_t tm = env.next_grid(marker, 0);
    env.run_to(tm + 70 + g.uniform(0, 10));
    uint32_t value = 30;
    while (env.now() < tm + 160) {
      ApbResult r;
      switch (g.uniform(0, 3)) {
        case 0: r = env.write(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), value++); break;
        case 1: r = env.read(EUL_TBL_GDL_ALGO_WORD(g.uniform(0, 255))); break;
        case 2: r = env.write(EUL_TBL_CAL_PU_WORD(g.uniform(0, 319)), g.uniform(0, 0xFFFF)); break;
        default: r = env.read(EUL_REG_STATUS); break;
      }
      if (r.done >= tm + 86 && r.done <= tm + 146) ++(r.err ? errors_seen : passes_seen);
      env.run(g.uniform(0, 4));
    }
    // what landed in the window reads back, compared with the model
    ApbResult seed = env.read(EUL_SHADOW(EUL_BANK_EGC_SEED_THR));
    env.expect(!seed.err, 0, "shadow read after the window", 0, 1);
    env.run_crossings(g.uniform(5, 30));
  }
  env.finish();
  env.expect(errors_seen + passes_seen >= 50, 0, "accesses inside the copy window", 50, errors_seen + passes_seen);
}

// TAU_SEED_THR and TAU_ISO_FRAC changed at markers of random phase; one shower between the two
// thresholds and one with an isolation energy between the two fractions show the bank of each crossing
void test_tau_swap(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  struct Cuts {
    uint64_t from;   // first crossing, by grid index
    unsigned thr, frac;
  };
  const unsigned thr_high = g.uniform(110, 130), thr_low = g.uniform(60, 80);
  const unsigned frac_low = 16, frac_high = 40;
  std::vector<Cuts> cuts = {{0, thr_high, frac_low}};
  auto cuts_at = [&](uint64_t n) {
    Cuts c = cuts.front();
    for (auto& k : cuts)
      if (n >= k.from) c = k;
    return c;
  };
  uint64_t marker_n = ~0ull;
  struct Placed {
    int between_row, between_col, iso_row, iso_col;
  };
  std::map<uint64_t, Placed> placed;
  unsigned big_thr = 0;   // set for the last swap, to a threshold with bit 12 set

  env.generator = [&](Event& ev, uint64_t n) {
    bool edge = n + 1 == marker_n || n == marker_n;
    if (n % 4 && !edge) return;
    if (big_thr) {
      // super-towers above 4096 need codes of the upper ranges, so they land near their value
      int row = static_cast<int>(g.uniform(0, kStRows - 1)), col = static_cast<int>(g.uniform(0, kStColumns - 1));
      g.st_deposit(ev, row, col, big_thr + g.uniform(200, 600), 50);
      g.mark_tau(ev, row, col);
      g.st_deposit(ev, (row + 5) % kStRows, col + 16, big_thr - g.uniform(200, 600), 50);
      g.mark_tau(ev, (row + 5) % kStRows, col + 16);
      settle_taus(ev);
      return;
    }
    // no pile-up next to the marker, so that T and I there are the constructed ones
    if (!edge) g.pileup(ev, 0.10, 8, 5);
    Placed p;
    p.iso_row = static_cast<int>(g.uniform(1, kStRows - 2));
    p.iso_col = static_cast<int>(g.uniform(0, kStColumns - 1));
    p.between_row = (p.iso_row + 5) % kStRows;
    p.between_col = (p.iso_col + 16) % kStColumns;
    g.tau(ev, g.random_tau(p.between_row, p.between_col, g.uniform(thr_low + 5, thr_high - 5), true));
    // four diagonal neighbours of a tenth each: I is 0.4 T, isolated at 40/64 and not at 16/64
    TauShower s;
    s.row = p.iso_row;
    s.col = p.iso_col;
    s.et = g.uniform(thr_high + 20, 300);
    s.ring = (1u << 0) | (1u << 2) | (1u << 5) | (1u << 7);
    s.ring_et = s.et / 10;
    g.tau(ev, s);
    settle_taus(ev);
    placed[n] = p;
  };
  env.start([&] {
    env.write_ok(EUL_SHADOW(EUL_BANK_TAU_SEED_THR), thr_high);
    env.write_ok(EUL_SHADOW(EUL_BANK_TAU_ISO_FRAC), frac_low);
    env.write_cond(1, cond_count(tau, 1, 0, 9, 0, 1));
    env.write_algo(0, {1, 1, 1, 1}, 127, kFirstOnly, 256);
    env.write_mask(1);
  });

  // per round: the crossing before the marker's and the marker's, checked and recorded
  const int rounds = 4;
  int checked[rounds][2] = {}, recorded[rounds][2] = {};
  bool between[rounds][2] = {}, isolated[rounds][2] = {};
  int skipped = 0;
  std::map<uint64_t, std::pair<int, int>> edges;   // grid index to round and side of the marker
  std::vector<uint64_t> whole;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    if (!ev || !x.tag.trig_en) return;
    if (!calorimeter_whole(x)) {
      ++skipped;
      return;
    }
    uint64_t n = env.grid_index(x.tag.start);
    whole.push_back(n);
    Cuts c = cuts_at(n);
    check_placed(env, x, *ev, c.thr);
    check_taus(env, x, tau_truth(*ev, c.thr), c.frac);
    auto edge = edges.find(n);
    auto it = placed.find(n);
    if (edge == edges.end() || it == placed.end()) return;
    auto [round, k] = edge->second;
    ++checked[round][k];
    env.expect(x.tag.first == (k == 1), x.tag.index, "first flag of the marker crossing", k == 1, x.tag.first);
    const Placed& p = it->second;
    const eul::calc::Tau& b = x.taus[p.between_row][p.between_col / 2];
    const eul::calc::Tau& i = x.taus[p.iso_row][p.iso_col / 2];
    between[round][k] = b.valid && b.phi == p.between_col;
    isolated[round][k] = i.valid && i.phi == p.iso_col && i.iso;
  };
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    const Event* ev = env.event(n);
    if (!ev || std::find(whole.begin(), whole.end(), n) == whole.end()) return;
    Cuts c = cuts_at(n);
    check_tau_record(env, r, n, tau_truth(*ev, c.thr), c.frac);
    auto edge = edges.find(n);
    if (edge != edges.end()) ++recorded[edge->second.first][edge->second.second];
  };

  for (int round = 0; round < rounds; ++round) {
    bool lower = round % 2 == 0;
    unsigned thr = lower ? thr_low : thr_high, frac = lower ? frac_high : frac_low;
    env.write_ok(EUL_SHADOW(EUL_BANK_TAU_SEED_THR), thr);
    env.write_ok(EUL_SHADOW(EUL_BANK_TAU_ISO_FRAC), frac);
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    uint64_t marker = env.next_grid(env.now() + 20, static_cast<int>(g.uniform(0, 9)));
    env.orbit_pulse(marker, 1);
    marker_n = env.grid_index(env.next_grid(marker, 0));
    edges[marker_n - 1] = {round, 0};
    edges[marker_n] = {round, 1};
    cuts.push_back({marker_n, thr, frac});
    env.run_to(env.grid(marker_n) + 160);
    ApbResult active_thr = env.read(EUL_ACTIVE(EUL_BANK_TAU_SEED_THR));
    ApbResult active_frac = env.read(EUL_ACTIVE(EUL_BANK_TAU_ISO_FRAC));
    env.expect(active_thr.rdata == thr, 0, "active TAU_SEED_THR after the swap", thr, active_thr.rdata);
    env.expect(active_frac.rdata == frac, 0, "active TAU_ISO_FRAC after the swap", frac, active_frac.rdata);
    env.run_crossings(g.uniform(10, 30));
  }

  // every writable bit of both registers, then a threshold above 4096
  env.write_ok(EUL_SHADOW(EUL_BANK_TAU_SEED_THR), ~0u);
  env.write_ok(EUL_SHADOW(EUL_BANK_TAU_ISO_FRAC), ~0u);
  ApbResult all_thr = env.read(EUL_SHADOW(EUL_BANK_TAU_SEED_THR));
  ApbResult all_frac = env.read(EUL_SHADOW(EUL_BANK_TAU_ISO_FRAC));
  env.expect(all_thr.rdata == 0x1FFFu, 0, "TAU_SEED_THR written with ones", 0x1FFF, all_thr.rdata);
  env.expect(all_frac.rdata == 0xFFu, 0, "TAU_ISO_FRAC written with ones", 0xFF, all_frac.rdata);
  unsigned thr = 4096 + g.uniform(100, 600);
  env.write_ok(EUL_SHADOW(EUL_BANK_TAU_SEED_THR), thr);
  env.write_ok(EUL_SHADOW(EUL_BANK_TAU_ISO_FRAC), frac_low);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  uint64_t marker = env.next_grid(env.now() + 20, static_cast<int>(g.uniform(0, 9)));
  env.orbit_pulse(marker, 1);
  marker_n = env.grid_index(env.next_grid(marker, 0));
  cuts.push_back({marker_n, thr, frac_low});
  int big_taus = 0;
  env.run_to(env.grid(marker_n));
  big_thr = thr;
  auto checks = env.on_crossing;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    checks(x, ev);
    if (env.grid_index(x.tag.start) < marker_n) return;
    for (auto& row : x.taus)
      for (auto& t : row) big_taus += t.valid;
  };
  env.run_crossings(30);
  env.finish();

  env.expect(big_taus >= 5, 0, "taus above a threshold of 4096 or more", 5, big_taus);
  env.expect(skipped == 0, 0, "crossings with a calorimeter lane taking no part", 0, skipped);
  for (int r = 0; r < rounds; ++r)
    for (int k = 0; k < 2; ++k) {
      std::string what = std::string(k ? " of the marker crossing" : " of the crossing before the marker") +
                         " in round " + std::to_string(r);
      env.expect(checked[r][k] == 1, 0, "checks" + what, 1, checked[r][k]);
      env.expect(recorded[r][k] == 1, 0, "records" + what, 1, recorded[r][k]);
    }
  // the lower threshold comes with the larger fraction, in rounds 0 and 2
  for (int r = 0; r < rounds; ++r) {
    bool lower = r % 2 == 0;
    env.expect(between[r][0] == !lower && between[r][1] == lower, 0,
               "shower between the thresholds found before and at the marker, round " + std::to_string(r),
               lower ? 2 : 1, between[r][0] + 2 * between[r][1]);
    env.expect(isolated[r][0] == !lower && isolated[r][1] == lower, 0,
               "tau isolated before and at the marker, round " + std::to_string(r), lower ? 2 : 1,
               isolated[r][0] + 2 * isolated[r][1]);
  }
}

}  // namespace tb
