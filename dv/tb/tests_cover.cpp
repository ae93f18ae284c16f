#include <algorithm>
#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "tests_cover.h"

namespace tb {

namespace {

void random_skews(Env& env, int lo, int hi) {
  for (int l = 0; l < kLanes; ++l) env.skew[l] = static_cast<int>(env.gen.uniform(lo, hi));
}

// pile-up, a shower, a jet, a few tracks and muons
void light_traffic(Env& env, Event& ev) {
  Gen& g = env.gen;
  g.pileup(ev, 0.05, 8);
  if (g.chance(0.5))
    g.shower(ev, static_cast<int>(g.uniform(0, kRings - 1)), static_cast<int>(g.uniform(0, kColumns - 1)),
             g.uniform(20, 200), g.chance(0.5));
  if (g.chance(0.5)) g.jet(ev, static_cast<int>(g.uniform(0, 9)), static_cast<int>(g.uniform(0, 31)), g.uniform(20, 400));
  g.stray_tracks(ev, static_cast<int>(g.uniform(0, 12)), {}, 4, 4);
  g.random_muons(ev, static_cast<int>(g.uniform(0, 4)));
}

void expect_reg(Env& env, uint32_t addr, uint32_t mask, uint32_t want, const std::string& what) {
  ApbResult r = env.read(addr);
  env.expect(!r.err, 0, what + " pslverr_o", 0, 1);
  env.expect((r.rdata & mask) == (want & mask), 0, what, want & mask, r.rdata & mask);
}

void expect_all_locked(Env& env, const std::string& when) {
  for (int w = 0; w < 3; ++w) {
    uint32_t all = w < 2 ? 0xFFFFFFFFu : EUL_LANE_EN2_MASK;
    expect_reg(env, EUL_REG_LANE_LOCK(w), ~0u, all, "LANE_LOCK" + std::to_string(w) + " " + when);
  }
}

}  // namespace

// every tower of some crossings occupied, so the jet window counts 512 and
// the pile-up bin clamps at 15
void test_cover_pileup_clamp(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t n) {
    if (n % 3 == 0)
      env.gen.pileup(ev, 1.0, 12, 5);
    else
      light_traffic(env, ev);
  };
  env.start([&] {
    env.write_ok(EUL_SHADOW(EUL_BANK_CAL_OCC_THR), 4);
    env.write_ok(EUL_SHADOW(EUL_BANK_JET_THR), 20);
    // a distinct density in every bin, bin 15 the largest
    for (unsigned q = 0; q < EUL_NUM_PU_DENSITY; ++q) {
      uint32_t word = 0;
      for (unsigned b = 0; b < 4; ++b) word |= (4 * q + b + 1) << (8 * b);
      env.write_ok(EUL_SHADOW(EUL_BANK_JET_PU_DENSITY(q)), word);
    }
    env.menu_accept_all();
  });
  env.run_crossings(90);
  expect_all_locked(env, "after full occupancy");
  env.finish();
}

// a hunting lane whose candidate frames fail at all ten start phases
// between two markers, then locks on the next good frame
void test_cover_phase_marks(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { light_traffic(env, ev); };
  env.start([&] { env.menu_accept_all(); }, 0);

  // the marker goes out at the next grid edge, and the first live frames with it
  uint64_t marker = env.grid_index(env.next_grid(env.now() + 1, 0));
  std::vector<int> lanes = {static_cast<int>(env.gen.uniform(0, kCalLanes - 1)),
                            static_cast<int>(env.gen.uniform(kFirstTrackLane, kFirstMuonLane - 1)),
                            static_cast<int>(env.gen.uniform(kFirstMuonLane, kLanes - 1))};
  const int kBadFrames = 24;
  for (int lane : lanes)
    for (int k = 0; k < kBadFrames; ++k) {
      FrameFault f;
      f.crc = true;
      // a forced start at word 1 to 9 opens a candidate one phase later each frame
      f.false_start = k == 0 ? -1 : 1 + (k - 1) % 9;
      env.faults[{marker + k, lane}] = f;
    }

  env.run_crossings(kBadFrames + 30);
  expect_all_locked(env, "after the failed candidates");
  env.run_crossings(40);
  env.finish();
}

// a swap requested while the derandomizer holds six records, applied at the marker
void test_cover_swap_busy(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { light_traffic(env, ev); };
  env.start([&] {
    env.write_ok(EUL_SHADOW(EUL_BANK_JET_THR), 20);
    env.menu_accept_all();
  });
  expect_reg(env, EUL_REG_STATUS, EUL_STATUS_ACTIVE_BANK, 1, "active bank after the first swap");
  env.run_crossings(20);

  env.ready = Ready::stalled;
  env.run_crossings(40);
  env.expect(env.held() == 6, 0, "records held with the stream stalled", 6, env.held());

  env.write_ok(EUL_SHADOW(EUL_BANK_JET_THR), 35);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.marker_next(static_cast<int>(env.gen.uniform(0, 9)), 1);
  env.run_crossings(3);
  env.expect(env.held() == 6, 0, "records held across the marker", 6, env.held());
  // the copy into the new shadow bank keeps the swap pending for a while
  env.run_crossings(20);
  expect_reg(env, EUL_REG_STATUS, EUL_STATUS_ACTIVE_BANK | EUL_STATUS_SWAP_PENDING, 0,
             "STATUS after the swap with six records held");
  expect_reg(env, EUL_ACTIVE(EUL_BANK_JET_THR), ~0u, 35, "active JET_THR after the swap");

  env.ready = Ready::half;
  env.run_crossings(60);
  env.finish();
}

// every crossing wanted, four rules of falling rate, so each one vetoes
void test_cover_rules(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { light_traffic(env, ev); };
  // count in the upper half, window in the lower
  const std::array<uint32_t, 4> rules = {(3u << 16) | 8u, (5u << 16) | 16u, (8u << 16) | 32u, (12u << 16) | 64u};
  env.start([&] {
    env.menu_accept_all();
    for (unsigned r = 0; r < rules.size(); ++r) env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(r)), rules[r]);
  });
  env.run_crossings(400);
  env.finish();
  env.expect(env.vetoes_rule >= 100, 0, "accepts vetoed by the rules", 100, env.vetoes_rule);
}

// all 80 tracks of a crossing inside one cluster's window and above the
// quality cut, with the window crossing the phi seam in some crossings
void test_cover_tracks_window(Env& env) {
  random_skews(env, 0, 12);
  const unsigned kQualityMin = 2;
  env.generator = [&](Event& ev, uint64_t n) {
    Gen& g = env.gen;
    if (n % 2) {
      light_traffic(env, ev);
      return;
    }
    g.pileup(ev, 0.03, 4);
    int ring = static_cast<int>(g.uniform(0, kRings - 1));
    int col = g.chance(0.3) ? (g.chance(0.5) ? 0 : kColumns - 1) : static_cast<int>(g.uniform(0, kColumns - 1));
    g.shower(ev, ring, col, g.uniform(40, 120), g.chance(0.5));
    // the window is four quarter units either side of the seed centre
    for (int i = 0; i < kTracks; ++i) {
      Track& t = ev.tracks[i];
      t.valid = true;
      t.quality = g.uniform(kQualityMin, 3);
      t.charge = g.uniform(0, 1);
      t.eta = static_cast<unsigned>(std::clamp(4 * ring + 2 + static_cast<int>(g.uniform(0, 8)) - 4, 0, 79));
      t.phi = static_cast<unsigned>((4 * col + 2 + static_cast<int>(g.uniform(0, 8)) - 4 + 256) % 256);
      t.z0 = g.random_z0();
      t.pt_code = encode(g.uniform(1, 150));
    }
  };
  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), 10);
    env.write_ok(EUL_SHADOW(EUL_BANK_TRK_WINDOW), (4u << EUL_TRK_WINDOW_DPHI_SHIFT) |
                                                      (4u << EUL_TRK_WINDOW_DETA_SHIFT) |
                                                      (kQualityMin << EUL_TRK_WINDOW_QMIN_SHIFT));
  });
  env.run_crossings(120);
  env.finish();
}

}  // namespace tb
