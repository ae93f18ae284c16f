#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"
#include "tests_bdt_cfg.h"
#include "tests_bdt.h"
#include "tests_cover.h"
#include "tests_tau.h"

namespace tb {

namespace {

// a small menu: always (prescaled), e/gamma, two jets, muon, ET sum
void small_menu(Env& env) {
  env.write_cond(0, 3);
  env.write_cond(1, cond_count(egamma, 30, 0, 19, 0x7, 1));
  env.write_cond(2, cond_count(jet, 40, 0, 9, 0, 2));
  env.write_cond(3, cond_count(muon, 50, 0, 79, 0x10, 1));
  env.write_cond(4, cond_sum(3));
  env.write_algo(0, {0, 0, 0, 0}, 127, kFirstOnly, 256 * 4);
  env.write_algo(1, {1, 1, 1, 1}, 127, kFirstOnly, 256);
  env.write_algo(2, {2, 2, 2, 2}, 127, kFirstOnly, 256);
  env.write_algo(3, {3, 3, 3, 3}, 127, kFirstOnly, 256);
  env.write_algo(4, {4, 4, 4, 4}, 1, kFirstOnly, 256);
  env.write_mask(0x1F);
}

uint32_t half(const RecordBeats& r, int first_beat, int entry) {
  uint64_t beat = r[first_beat + entry / 2];
  return static_cast<uint32_t>(entry % 2 ? beat >> 32 : beat);
}
uint32_t eg_entry(const RecordBeats& r, int i) { return half(r, 5, i); }
uint32_t jet_entry(const RecordBeats& r, int i) { return half(r, 11, i); }
// eta and phi of a jet entry
std::pair<int, int> jet_position(uint32_t e) {
  return {static_cast<int>((e >> 25) & 0xF), static_cast<int>((e >> 20) & 0x1F)};
}
uint32_t muon_entry(const RecordBeats& r, int i) { return half(r, 17, i); }

uint32_t lanes_all(int word) { return word < 2 ? 0xFFFFFFFFu : EUL_LANE_EN2_MASK; }

void expect_reg(Env& env, uint32_t addr, uint32_t mask, uint32_t want, const std::string& what) {
  ApbResult r = env.read(addr);
  env.expect(!r.err, 0, what + " pslverr_o", 0, 1);
  env.expect((r.rdata & mask) == (want & mask), 0, what, want & mask, r.rdata & mask);
}

void expect_locked(Env& env, const std::string& when) {
  for (int w = 0; w < 3; ++w) expect_reg(env, EUL_REG_LANE_LOCK(w), ~0u, lanes_all(w), "LANE_LOCK" + std::to_string(w) + " " + when);
}

// smoke
void test_smoke(Env& env) {
  random_skews(env, 0, 3);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] {
    standard_thresholds(env);
    small_menu(env);
  });
  env.run_crossings(250);
  expect_locked(env, "after traffic");
  env.finish();
  env.expect(env.records.size() >= 20, 0, "records out", 20, env.records.size());
}

// skew_sweep
void test_skew_sweep(Env& env) {
  unsigned s = static_cast<unsigned>(env.opt.seed);
  for (int l = 0; l < kLanes; ++l) {
    if (l < kFirstTrackLane)
      env.skew[l] = static_cast<int>((l + 5 * s) % 13);
    else if (l < kFirstMuonLane)
      env.skew[l] = static_cast<int>((l - kFirstTrackLane + 8 * s) % 13);
    else
      env.skew[l] = static_cast<int>((l - kFirstMuonLane + 4 * s + 10) % 13);
  }
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] {
    standard_thresholds(env);
    small_menu(env);
  });
  env.run_crossings(150);
  for (int l = 0; l < kLanes; ++l)
    expect_reg(env, EUL_REG_LANE_STAT(l), EUL_LANE_STAT_SKEW_MASK | EUL_LANE_STAT_LOCKED | EUL_LANE_STAT_MASKED,
               static_cast<uint32_t>(env.skew[l]) | EUL_LANE_STAT_LOCKED, "LANE_STAT " + std::to_string(l));
  env.finish();
}

// lane_errors
struct LaneFault {
  int lane;
  uint64_t n;
  FrameFault fault;
  const char* name;
};

void test_lane_errors(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] {
    standard_thresholds(env);
    env.menu_accept_all();
  });

  const int kinds = 4;
  const char* names[kinds] = {"crc", "slip", "no_start", "valid_drop"};
  std::vector<int> lanes = {static_cast<int>(env.gen.uniform(0, 63)), static_cast<int>(env.gen.uniform(64, 71)),
                            static_cast<int>(env.gen.uniform(72, 75))};
  std::map<uint64_t, int> fault_lane;   // grid index to lane
  std::map<int, uint64_t> masked_from;  // lane to first crossing index masked
  std::map<int, uint64_t> cleared_at;   // lane to clear completion edge

  env.on_crossing = [&](const eul::CrossingResult& x, const Event*) {
    if (!x.tag.trig_en) return;
    uint64_t n = env.grid_index(x.tag.start);
    for (int l = 0; l < kLanes; ++l) {
      bool want_err = fault_lane.count(n) && fault_lane[n] == l;
      env.expect(x.lane_err[l] == want_err, x.tag.index, "lane error flag of lane " + std::to_string(l), want_err,
                 x.lane_err[l]);
      bool masked = false;
      auto it = masked_from.find(l);
      if (it != masked_from.end() && n > it->second) {
        auto c = cleared_at.find(l);
        masked = c == cleared_at.end() || x.tag.start + 14 < c->second + 2;
      }
      env.expect(x.taking_part[l] == !masked, x.tag.index, "lane " + std::to_string(l) + " taking part",
                 !masked, x.taking_part[l]);
    }
  };

  int fault_records = 0;
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    uint64_t want_low = 0, want_high = 0;
    auto it = fault_lane.find(n);
    if (it != fault_lane.end()) {
      ++fault_records;
      if (it->second < 64)
        want_low = 1ull << it->second;
      else
        want_high = 1ull << (it->second - 64);
    }
    env.expect((r[3] & 0xFFF) == want_high, n, "record lane errors of lanes 64 to 75", want_high, r[3] & 0xFFF);
    env.expect(r[4] == want_low, n, "record lane errors of lanes 0 to 63", want_low, r[4]);
  };

  for (int kind = 0; kind < kinds; ++kind)
    for (int lane : lanes) {
      FrameFault f;
      if (kind == 0) f.crc = true;
      if (kind == 1) f.slip = true;
      if (kind == 2) f.no_start = true;
      if (kind == 3) f.valid_drop = static_cast<int>(env.gen.uniform(0, 9));
      uint64_t n = env.grid_index(env.next_grid(env.now() + 30));
      env.faults[{n, lane}] = f;
      fault_lane[n] = lane;
      masked_from[lane] = n;
      cleared_at.erase(lane);
      env.note(std::string("fault ") + names[kind] + " on lane " + std::to_string(lane));
      env.run_crossings(8);

      int w = EUL_LANE_WORD(lane);
      for (int i = 0; i < 3; ++i) {
        uint32_t want = i == w ? EUL_LANE_BIT(lane) : 0;
        expect_reg(env, EUL_REG_LANE_MASK(i), ~0u, want, std::string("LANE_MASK after ") + names[kind]);
        expect_reg(env, EUL_REG_LANE_ERR(i), ~0u, want, std::string("LANE_ERR after ") + names[kind]);
      }
      expect_locked(env, std::string("after ") + names[kind]);
      ApbResult clear = env.write(EUL_REG_LANE_ERR(w), EUL_LANE_BIT(lane));
      env.expect(!clear.err, 0, "LANE_ERR clear pslverr_o", 0, 1);
      cleared_at[lane] = clear.done;
      env.run_crossings(4);
      for (int i = 0; i < 3; ++i) expect_reg(env, EUL_REG_LANE_MASK(i), ~0u, 0, "LANE_MASK after clear");
      ApbResult stat = env.read(EUL_REG_LANE_STAT(lane));
      env.expect((stat.rdata >> EUL_LANE_STAT_ERR_CNT_SHIFT) >= 1, 0, "LANE_STAT error count", 1,
                 stat.rdata >> EUL_LANE_STAT_ERR_CNT_SHIFT);
    }
  // a lane switched off through LANE_EN takes no part from the next word-0 read
  // at least two cycles on, and takes part again once switched back on
  int off_lane = static_cast<int>(env.gen.uniform(0, kLanes - 1));
  int off_word = EUL_LANE_WORD(off_lane);
  uint64_t off_done = 0, on_done = ~0ull;
  int off_crossings = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event*) {
    uint64_t read = x.tag.start + 14;
    bool off = off_done && read >= off_done + 2 && !(on_done != ~0ull && read >= on_done + 2);
    if (off) ++off_crossings;
    if (x.tag.trig_en || off)
      env.expect(x.taking_part[off_lane] == !off, x.tag.index,
                 "lane " + std::to_string(off_lane) + " taking part with LANE_EN", !off, x.taking_part[off_lane]);
  };
  env.on_record = nullptr;
  off_done = env.write(EUL_REG_LANE_EN(off_word), lanes_all(off_word) & ~EUL_LANE_BIT(off_lane)).done;
  env.run_crossings(10);
  on_done = env.write(EUL_REG_LANE_EN(off_word), lanes_all(off_word)).done;
  env.run_crossings(10);
  env.finish();
  env.expect(fault_records >= 1, 0, "records of crossings with a lane error", 1, fault_records);
  env.expect(off_crossings >= 5, 0, "crossings with the lane switched off", 5, off_crossings);
}

// r11_track_crc
void test_r11_track_crc(Env& env) {
  random_skews(env, 0, 12);
  int bad_lane = static_cast<int>(env.gen.uniform(kFirstTrackLane, kFirstMuonLane - 1));
  uint64_t fault_n = ~0ull;
  env.generator = [&](Event& ev, uint64_t n) {
    env.gen.pileup(ev, 0.03, 4);
    if (n > fault_n) {
      env.gen.shower(ev, 0, 63, env.gen.uniform(30, 120), false);
      env.gen.shower(ev, 0, 1 + static_cast<int>(env.gen.uniform(0, 1)) * 2, env.gen.uniform(30, 120), false);
      if (env.gen.chance(0.5)) env.gen.shower(ev, 0, 61, env.gen.uniform(30, 120), false);
    }
  };
  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), 10);
  });
  fault_n = env.grid_index(env.next_grid(env.now() + 20));
  FrameFault f;
  f.crc = true;
  env.faults[{fault_n, bad_lane}] = f;

  int photons = 0;
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    if (n <= fault_n + 1) return;
    for (int i = 0; i < 12; ++i) {
      uint32_t e = eg_entry(r, i);
      if (!(e >> 31)) continue;
      unsigned ring = (e >> 24) & 0x1F, cat = (e >> 29) & 3;
      if (ring > 1) continue;
      ++photons;
      env.expect(cat == 0, n, "category of a photon at ring " + std::to_string(ring) + " column " +
                                  std::to_string((e >> 18) & 0x3F), 0, cat);
    }
  };
  env.run_crossings(160);
  expect_reg(env, EUL_REG_LANE_MASK(2), ~0u, EUL_LANE_BIT(bad_lane), "LANE_MASK2 after the CRC error");
  env.finish();
  env.expect(photons >= 20, 0, "photons next to the seam checked", 20, photons);
}

// r4_startup_resync
void test_r4_startup_resync(Env& env) {
  random_skews(env, 0, 12);
  env.skew[0] = 10, env.skew[1] = 11, env.skew[2] = 12;
  env.skew[kFirstTrackLane] = 12, env.skew[kFirstMuonLane] = 11;
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev, 0.08); };
  int rejects_guarded = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event*) {
    if (!x.tag.trig_en) ++rejects_guarded;
  };

  // start-up with the reset released at every phase of a crossing
  for (int phase = 0; phase < 10; ++phase) {
    env.run_to(env.next_grid(env.now() + 1, phase));
    env.start([&] {
      standard_thresholds(env);
      env.menu_accept_all();
    });
    env.run_crossings(4);
    expect_reg(env, EUL_REG_STATUS, EUL_STATUS_TRIG_EN, EUL_STATUS_TRIG_EN, "trigger-enable after start-up");
  }

  // resync at every phase, marker two orbits later
  for (int phase = 0; phase < 10; ++phase) {
    env.write(EUL_REG_EVENTS, EUL_EVENTS_MASK);
    uint64_t at = env.next_grid(env.now() + 1, phase);
    env.resync_pulse(at, 1 + phase % 3);
    env.run_to(at + 1);
    env.run_crossings(5);
    expect_reg(env, EUL_REG_STATUS, EUL_STATUS_TRIG_EN, 0, "trigger-enable after a resync");
    expect_reg(env, EUL_REG_EVENTS, EUL_EVENTS_RESYNC_OFF, phase ? EUL_EVENTS_RESYNC_OFF : 0,
               "RESYNC_OFF after a resync at phase " + std::to_string(phase));
    env.marker_next(0, 1);
    env.run_crossings(8);
    expect_locked(env, "after the resync");
    expect_reg(env, EUL_REG_STATUS, EUL_STATUS_TRIG_EN, EUL_STATUS_TRIG_EN, "trigger-enable after the marker");
  }

  // resync at the marker's crossing and at the one before: the guard stays for that orbit
  for (int round = 0; round < 4; ++round) {
    int before = round % 2;
    uint64_t marker_at = env.next_grid(env.now() + 35, 0);
    // applied at the marker's crossing or at the one before, taken on or off a strobe
    env.resync_pulse(marker_at - 10 * before - (round >= 2 ? 4 : 0), 1);
    env.orbit_pulse(marker_at, 1);
    env.run_to(marker_at + 1);
    env.run_crossings(12);
    expect_reg(env, EUL_REG_STATUS, EUL_STATUS_TRIG_EN, 0, "trigger-enable in the orbit of the resync");
    env.marker_next(0, 1);
    env.run_crossings(8);
    expect_reg(env, EUL_REG_STATUS, EUL_STATUS_TRIG_EN, EUL_STATUS_TRIG_EN, "trigger-enable one orbit later");
  }
  env.finish();
  env.expect(rejects_guarded > 0, 0, "crossings with trigger-enable low", 1, rejects_guarded);
}

// r3_marker_phase
void test_r3_marker_phase(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] {
    standard_thresholds(env);
    small_menu(env);
  });
  for (int phase = 0; phase < 11; ++phase) {
    int hold = phase == 10 ? 12 : 1;
    int p = phase == 10 ? static_cast<int>(env.gen.uniform(0, 9)) : phase;
    env.write(EUL_REG_EVENTS, EUL_EVENTS_MASK);
    env.marker_next(p, hold);
    env.run_crossings(6);
    expect_locked(env, "after a marker at phase " + std::to_string(p));
    expect_reg(env, EUL_REG_EVENTS, EUL_EVENTS_MARKER_OFF, p ? EUL_EVENTS_MARKER_OFF : 0,
               "MARKER_OFF after a marker at phase " + std::to_string(p));
    for (int w = 0; w < 3; ++w) expect_reg(env, EUL_REG_LANE_MASK(w), ~0u, 0, "LANE_MASK after a marker");
    env.run_crossings(static_cast<uint64_t>(env.gen.uniform(3, 30)));
  }

  // a strobe off the grid and a missing strobe set STROBE_ERR and change nothing else
  for (int missing = 0; missing < 2; ++missing) {
    env.write(EUL_REG_EVENTS, EUL_EVENTS_MASK);
    uint64_t at = env.next_grid(env.now() + 5, missing ? 0 : static_cast<int>(env.gen.uniform(1, 9)));
    env.strobe_flip.insert(at);
    env.run_crossings(3);
    expect_reg(env, EUL_REG_EVENTS, EUL_EVENTS_MASK, EUL_EVENTS_STROBE_ERR,
               missing ? "EVENTS after a missing strobe" : "EVENTS after a strobe off the grid");
    expect_locked(env, "after a strobe error");
    env.run_crossings(10);
  }
  env.finish();
}

// false_lock
void test_false_lock(Env& env) {
  random_skews(env, 1, 9);
  env.continuous = true;
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.reset(4);
  env.write_cond(0, 3);
  env.write_algo(0, {0, 0, 0, 0}, 127, kFirstOnly, 256);
  env.write_mask(1);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);

  uint64_t marker_at = env.next_grid(env.now() + 25, 0);
  uint64_t m = env.grid_index(marker_at);
  for (int l = 0; l < kLanes; ++l) {
    FrameFault f;
    // a start bit in a word of frame m-1 that arrives after the marker
    f.false_start = static_cast<int>(env.gen.uniform(10 - env.skew[l], 9));
    env.faults[{m - 1, l}] = f;
  }
  env.orbit_pulse(marker_at, 1);
  env.run_to(marker_at + 1);
  // frames of the traffic carry start bits in their side bits too, so a
  // lane can need several crossings before its real start is free
  env.run_crossings(30);
  expect_locked(env, "after false starts");
  for (int w = 0; w < 3; ++w) {
    expect_reg(env, EUL_REG_LANE_MASK(w), ~0u, 0, "LANE_MASK after false starts");
    expect_reg(env, EUL_REG_LANE_ERR(w), ~0u, 0, "LANE_ERR after false starts");
  }
  for (int l = 0; l < kLanes; ++l)
    expect_reg(env, EUL_REG_LANE_STAT(l), EUL_LANE_STAT_SKEW_MASK, static_cast<uint32_t>(env.skew[l]),
               "LANE_STAT skew " + std::to_string(l));
  env.run_crossings(40);
  env.finish();
}

// continuous_lock: frames sent across the first marker with skews of 10 to 12
void test_continuous_lock(Env& env) {
  random_skews(env, 0, 12);
  for (int l = 0; l < kLanes; l += 5) env.skew[l] = 10 + l % 3;
  env.continuous = true;
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] { env.menu_accept_all(); }, 20);
  expect_locked(env, "20 crossings after the first marker");
  for (int l = 0; l < kLanes; ++l)
    if (!(env.read(EUL_REG_LANE_STAT(l)).rdata & EUL_LANE_STAT_LOCKED))
      std::printf("lane %d with skew %d is not locked\n", l, env.skew[l]);
  env.run_crossings(20);
  env.finish();
}

// cal_tables
void test_cal_tables(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t n) {
    if (n % 3 == 0)
      env.gen.random_codes(ev);
    else
      traffic(env, ev, 0.02 + 0.3 * env.gen.uniform(0, 3));
  };

  // a table write in the first cycle after the internal reset ends
  env.set_reset(true);
  env.run(4);
  env.set_reset(false);
  env.run_to(env.reset_release() + 2);
  uint32_t early = 0x5A00u | env.gen.uniform(0, 255);
  ApbResult first = env.write(EUL_TBL_CAL_PU_WORD(7), early);
  env.expect(!first.err, 0, "table write in the first cycle after reset", 0, 1);

  standard_thresholds(env);
  env.menu_accept_all();
  env.write_ok(EUL_SHADOW(EUL_BANK_CAL_OCC_THR), env.gen.uniform(0, 12));
  for (unsigned r = 0; r < EUL_NUM_RINGS; ++r) {
    // gains above unity so that saturation at 1023 is reached
    uint32_t gain = env.gen.uniform(0, 255) | (env.gen.uniform(0, 255) << 8);
    if (r % 5 == 0) gain = 0xFFFF;
    env.write_ok(EUL_SHADOW(EUL_BANK_CAL_GAIN(r)), gain);
  }
  env.write_ok(EUL_SHADOW(EUL_BANK_JET_PU_DENSITY(0)), 0x04030201u);
  env.write_ok(EUL_SHADOW(EUL_BANK_JET_PU_DENSITY(1)), 0x08070605u);

  std::vector<uint32_t> mask(EUL_TBL_CAL_MASK_WORDS), pu(EUL_TBL_CAL_PU_WORDS);
  for (auto& w : mask) w = env.gen.chance(0.3) ? (env.gen.uniform(0, 0xFFFF) << 16 | env.gen.uniform(0, 0xFFFF)) : 0;
  for (auto& w : pu) w = env.gen.uniform(0, 0xFFFF);
  pu[7] = early;
  for (unsigned w = 0; w < EUL_TBL_CAL_MASK_WORDS; ++w) env.write_ok(EUL_TBL_CAL_MASK_WORD(w), mask[w]);
  for (unsigned w = 0; w < EUL_TBL_CAL_PU_WORDS; ++w)
    if (w != 7) env.write_ok(EUL_TBL_CAL_PU_WORD(w), pu[w]);
  ApbResult back = env.read(EUL_TBL_CAL_PU_WORD(7));
  env.expect(back.rdata == early, 0, "read back of the first write after reset", early, back.rdata);

  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.marker_next(0, 1);
  env.run_crossings(20);

  // every word under traffic, in the shadow bank, which now holds a copy
  for (unsigned w = 0; w < EUL_TBL_CAL_MASK_WORDS; ++w) {
    ApbResult r = env.read(EUL_TBL_CAL_MASK_WORD(w));
    env.expect(r.rdata == mask[w], 0, "CAL_MASK word " + std::to_string(w) + " after the swap copy", mask[w], r.rdata);
  }
  for (unsigned w = 0; w < EUL_TBL_CAL_PU_WORDS; ++w) {
    ApbResult r = env.read(EUL_TBL_CAL_PU_WORD(w));
    env.expect(r.rdata == pu[w], 0, "CAL_PU word " + std::to_string(w) + " after the swap copy", pu[w], r.rdata);
  }
  // every word written again under traffic, then swapped in
  for (unsigned w = 0; w < EUL_TBL_CAL_MASK_WORDS; ++w) {
    mask[w] = env.gen.chance(0.5) ? 0 : (w % 2 ? ~mask[w] : env.gen.uniform(0, 0xFFFF));
    env.write_ok(EUL_TBL_CAL_MASK_WORD(w), mask[w]);
  }
  for (unsigned w = 0; w < EUL_TBL_CAL_PU_WORDS; ++w) {
    pu[w] ^= 0x0101u * env.gen.uniform(0, 3);
    env.write_ok(EUL_TBL_CAL_PU_WORD(w), pu[w]);
  }
  env.write_ok(EUL_SHADOW(EUL_BANK_CAL_OCC_THR), env.gen.uniform(0, 40));
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.marker_next(static_cast<int>(env.gen.uniform(0, 9)), 1);
  env.run_crossings(20);
  for (unsigned w = 0; w < EUL_TBL_CAL_MASK_WORDS; w += 7) {
    ApbResult r = env.read(EUL_TBL_CAL_MASK_WORD(w));
    env.expect(r.rdata == mask[w], 0, "CAL_MASK word " + std::to_string(w) + " after the second swap", mask[w], r.rdata);
  }
  for (unsigned w = 0; w < EUL_TBL_CAL_PU_WORDS; w += 7) {
    ApbResult r = env.read(EUL_TBL_CAL_PU_WORD(w));
    env.expect(r.rdata == pu[w], 0, "CAL_PU word " + std::to_string(w) + " after the second swap", pu[w], r.rdata);
  }
  env.run_crossings(60);
  env.finish();
  std::printf("worst table access: %" PRIu64 " cycles from the setup phase\n", env.apb_table_worst);
  env.expect(env.apb_table_worst <= kTableBound, 0, "worst table access", kTableBound, env.apb_table_worst);
}

// eg_efficiency
void test_eg_efficiency(Env& env) {
  const unsigned threshold = 20;
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) {
    // pile-up codes above the occupancy threshold of 4, so 10% is what the block counts
    env.gen.pileup(ev, 0.10, 8, 5);
    std::vector<std::pair<int, int>> used, photons;
    for (int i = 0; i < 4; ++i) {
      int r = 0, c = 0;
      for (int tries = 0; tries < 100; ++tries) {
        r = static_cast<int>(env.gen.uniform(0, kRings - 1));
        c = static_cast<int>(env.gen.uniform(0, kColumns - 1));
        bool apart = true;
        for (auto [ur, uc] : used) {
          int dc = std::abs(uc - c);
          dc = std::min(dc, kColumns - dc);
          if (std::abs(ur - r) < 6 && dc < 6) apart = false;
        }
        if (apart) break;
      }
      used.push_back({r, c});
      bool electron = i % 2 == 0;
      env.gen.shower(ev, r, c, 2 * threshold, electron);
      if (!electron) photons.push_back({r, c});
    }
    env.gen.stray_tracks(ev, 10, used, 4, 4);
  };
  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), threshold);
    // isolation at half and hadronic fraction at a quarter of the cluster ET,
    // with 4 subtracted from every tower once a ring has 4 or more occupied
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_CUTS), (32u << 8) | 16u);
    for (unsigned r = 0; r < EUL_NUM_RINGS; ++r)
      for (unsigned bin = 1; bin < 16; ++bin) env.write_ok(EUL_TBL_CAL_PU_WORD(EUL_CAL_PU_INDEX(r, bin)), 0x0404u);
  });

  int found[2] = {0, 0}, total[2] = {0, 0};
  uint64_t occupied = 0, towers = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event*) {
    if (!x.tag.trig_en) return;
    for (int r = 0; r < kRings; ++r) occupied += x.cal.occ[r];
    towers += kRings * kColumns;
  };
  std::vector<std::string> misses;
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    const Event* ev = env.event(n);
    if (!ev) return;
    for (const Truth& t : ev->truth) {
      int kind = t.kind == Truth::electron ? 1 : 0;
      ++total[kind];
      bool hit = false;
      for (int i = 0; i < 12; ++i) {
        uint32_t e = eg_entry(r, i);
        if ((e >> 31) && static_cast<int>((e >> 24) & 0x1F) == t.eta &&
            static_cast<int>((e >> 18) & 0x3F) == t.phi && ((e >> 29) & 3) == static_cast<unsigned>(kind))
          hit = true;
      }
      if (hit) {
        ++found[kind];
        continue;
      }
      std::string why = "not in the sorted list";
      for (int i = 0; i < 12; ++i) {
        uint32_t e = eg_entry(r, i);
        if ((e >> 31) && static_cast<int>((e >> 24) & 0x1F) == t.eta && static_cast<int>((e >> 18) & 0x3F) == t.phi)
          why = "category " + std::to_string((e >> 29) & 3) + ", ET " + std::to_string(e & 0xFFF);
      }
      const Xing* x = nullptr;
      for (auto& c : env.xings)
        if (c.n == n) x = &c;
      if (x && why == "not in the sorted list") {
        std::array<bool, kCalLanes> on;
        on.fill(true);
        Towers tw = make_towers(*ev, *x->cfg, on);
        bool seed = false;
        for (auto& o : brute_egamma(tw, *x->cfg))
          if (o.ring == t.eta && o.col == t.phi) seed = true;
        int iso = 0, core = 0;
        for (int dr = -2; dr <= 2; ++dr)
          for (int dc = -2; dc <= 2; ++dc) {
            int rr = t.eta + dr, cc = (t.phi + dc + kColumns) % kColumns;
            if (rr < 0 || rr >= kRings) continue;
            iso += tw.e[rr][cc] + tw.h[rr][cc];
          }
        core = tw.e[t.eta][t.phi];
        why = std::string(seed ? "candidate dropped" : "no candidate") + ", seed tower " + std::to_string(core) +
              ", 5x5 sum " + std::to_string(iso);
      }
      misses.push_back(std::string(kind ? "electron" : "photon") + " crossing " + std::to_string(n) + " ring " +
                       std::to_string(t.eta) + " column " + std::to_string(t.phi) + ": " + why);
    }
  };
  env.run_crossings(400);
  env.finish();
  for (auto& m : misses) std::printf("miss: %s\n", m.c_str());
  double occupancy = towers ? static_cast<double>(occupied) / towers : 0;
  std::printf("occupancy: %.3f\n", occupancy);
  env.expect(occupancy >= 0.09 && occupancy <= 0.13, 0, "pile-up occupancy per mille", 100,
             static_cast<uint64_t>(occupancy * 1000));
  for (int kind = 0; kind < 2; ++kind) {
    env.expect(total[kind] >= 100, 0, std::string(kind ? "electrons" : "photons") + " seen", 100, total[kind]);
    if (total[kind]) {
      double eff = static_cast<double>(found[kind]) / total[kind];
      std::printf("efficiency %s: %d of %d (%.3f)\n", kind ? "electron" : "photon", found[kind], total[kind], eff);
      env.expect(eff >= 0.95, 0, std::string(kind ? "electron" : "photon") + " efficiency per mille", 950,
                 static_cast<uint64_t>(eff * 1000));
    }
  }
}

// eg_corners
void test_eg_corners(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t n) {
    Gen& g = env.gen;
    g.pileup(ev, 0.03, 4);
    int ring = static_cast<int>(g.uniform(0, kRings - 1));
    unsigned et = g.uniform(20, 60);
    switch (n % 5) {
      case 0:  // equal towers across the seam
        ev.em[ring][63] = ev.em[ring][0] = static_cast<uint8_t>(et);
        break;
      case 1:  // rings 0 and 19
        g.shower(ev, 0, static_cast<int>(g.uniform(0, 63)), g.uniform(30, 150), g.chance(0.5));
        g.shower(ev, 19, static_cast<int>(g.uniform(0, 63)), g.uniform(30, 150), g.chance(0.5));
        break;
      case 2: {  // seeds on both sides of a ring-pair boundary
        int row = static_cast<int>(g.uniform(0, 8));
        int c = static_cast<int>(g.uniform(0, 63));
        ev.em[2 * row + 1][c] = static_cast<uint8_t>(et);
        ev.em[2 * row + 2][(c + 2) % 64] = static_cast<uint8_t>(et);
        ev.em[2 * row + 2][(c + 32) % 64] = static_cast<uint8_t>(et);
        ev.em[2 * row + 1][(c + 33) % 64] = static_cast<uint8_t>(et + 1);
        break;
      }
      case 3: {  // all 80 tracks in one cluster's window
        int c = static_cast<int>(g.uniform(0, 63));
        g.shower(ev, ring, c, 60, false);
        for (int i = 0; i < kTracks; ++i) {
          Track& t = ev.tracks[i];
          t.valid = true;
          t.quality = g.uniform(0, 3);
          t.eta = static_cast<unsigned>(std::clamp(4 * ring + 2 + static_cast<int>(g.uniform(0, 8)) - 4, 0, 79));
          t.phi = static_cast<unsigned>((4 * c + 2 + static_cast<int>(g.uniform(0, 8)) - 4 + 256) % 256);
          t.z0 = g.random_z0();
          t.pt_code = encode(g.uniform(1, 150));
        }
        break;
      }
      default:  // different showers back to back
        traffic(env, ev, 0.05);
        break;
    }
  };
  int seam_checked = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    if (!ev || env.grid_index(x.tag.start) % 5 != 0 || !x.taking_part[0] || !x.taking_part[63]) return;
    for (int r = 0; r < kRings; ++r) {
      if (ev->em[r][63] < 20 || ev->em[r][63] != ev->em[r][0]) continue;
      int count = 0;
      for (auto& row : x.egc)
        for (auto& cand : row)
          if (cand.valid && cand.eta == r && (cand.phi == 63 || cand.phi == 0)) ++count;
      env.expect(count == 1, x.tag.index, "candidates for equal towers across the seam, ring " + std::to_string(r), 1,
                 count);
      ++seam_checked;
    }
  };
  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), 10);
    env.write_ok(EUL_SHADOW(EUL_BANK_TRK_WINDOW), (4u << 8) | 4u | (2u << 16));
  });
  env.run_crossings(300);
  env.finish();
  env.expect(seam_checked >= 30, 0, "seam cases checked", 30, seam_checked);
}

// jets
int32_t kc(int c) {
  static const int32_t mag[16] = {65457, 64827, 63572, 61705, 59244, 56212, 52639, 48559,
                                  44011, 39040, 33692, 28020, 22078, 15924, 9616,  3216};
  int q = c / 16, i = c % 16;
  switch (q) {
    case 0: return mag[i];
    case 1: return -mag[15 - i];
    case 2: return -mag[i];
    default: return mag[15 - i];
  }
}
int32_t sc(int c) { return kc((c + 48) % 64); }
int32_t jm(int m) { return static_cast<int32_t>(std::lround(32768.0 * std::cos(m * 2.0 * M_PI / 32.0))); }
int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }
int32_t sat16(int64_t v) { return static_cast<int32_t>(std::clamp<int64_t>(v, -32768, 32767)); }

void test_jets(Env& env) {
  random_skews(env, 0, 12);
  const unsigned jet_et = 40;
  uint32_t met2_target = 0, mht2_target = 0;
  int met_column = 5 + static_cast<int>(env.opt.seed % 7) * 8;
  unsigned met_et = 200 + 40 * static_cast<unsigned>(env.opt.seed % 5);
  {
    // single deposit of met_et in two towers of one column
    int64_t ex = floor_div(static_cast<int64_t>(met_et) * kc(met_column), 65536);
    int64_t ey = floor_div(static_cast<int64_t>(met_et) * sc(met_column), 65536);
    int64_t a = sat16(floor_div(ex, 16)), b = sat16(floor_div(ey, 16));
    met2_target = static_cast<uint32_t>(a * a + b * b);
    // one jet of met_et at position (i, j) with j = met_column / 2 - 1
    int j = (met_column / 2 + 31) % 32, m = (j + 1) % 32;
    int64_t hx = floor_div(static_cast<int64_t>(met_et) * jm(m), 32768);
    int64_t hy = floor_div(static_cast<int64_t>(met_et) * jm((m - 8 + 32) % 32), 32768);
    int64_t c = sat16(floor_div(hx, 16)), d = sat16(floor_div(hy, 16));
    mht2_target = static_cast<uint32_t>(c * c + d * d);
  }

  struct Want {
    std::vector<std::pair<int, int>> jets;   // position (i, j)
    unsigned ht = 0;
  };
  std::map<uint64_t, Want> wants;
  env.generator = [&](Event& ev, uint64_t n) {
    Gen& g = env.gen;
    Want w;
    int row = static_cast<int>(g.uniform(2, 7)), col = static_cast<int>(g.uniform(0, 31));
    auto put = [&](int i, int j, unsigned et) {
      g.jet(ev, i, (j + 32) % 32, et);
      w.jets.push_back({i, (j + 31) % 32});
      w.ht += et;
    };
    switch (n % 7) {
      case 0: put(row, col, jet_et), put(row, col + 4, jet_et); break;
      case 1: put(row - 2, col, jet_et), put(row + 2, col, jet_et); break;
      case 2: put(row, 30, jet_et), put(row, 2, jet_et); break;
      case 3:
        g.supertower(ev, row, 4, 100);
        g.supertower(ev, row, 5, 1);
        g.supertower(ev, row, 8, 100);
        w.jets = {{row, 4}, {row, 7}};
        w.ht = 201;
        break;
      case 4: put(0, col, jet_et), put(9, (col + 10) % 32, jet_et); break;
      case 5:
        // towers of one column, rings 8 and 9, so both land in one super-tower
        ev.had[8][met_column] = static_cast<uint8_t>(encode(met_et / 2));
        ev.had[9][met_column] = static_cast<uint8_t>(encode(met_et - met_et / 2));
        w.jets = {{4, (met_column / 2 + 31) % 32}};
        w.ht = met_et;
        break;
      default: traffic(env, ev, 0.05); return;
    }
    wants[n] = w;
  };
  int checked = 0;
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    auto it = wants.find(n);
    if (it == wants.end()) return;
    const Want& w = it->second;
    std::set<std::pair<int, int>> got;
    for (int i = 0; i < 12; ++i) {
      uint32_t e = jet_entry(r, i);
      if (e >> 31) got.insert(jet_position(e));
    }
    for (auto& p : w.jets)
      env.expect(got.count(p) == 1, n, "jet at row " + std::to_string(p.first) + " column " + std::to_string(p.second) +
                                           " (generator truth)", 1, got.count(p));
    env.expect((r[21] >> 32) == w.ht, n, "HT against the generator", w.ht, r[21] >> 32);
    if (n % 7 == 5) {
      uint32_t bits = static_cast<uint32_t>(r[3] >> 32);
      uint32_t met2 = static_cast<uint32_t>(r[23]), mht2 = static_cast<uint32_t>(r[23] >> 32);
      env.expect(met2 == met2_target, n, "MET2 against the harness", met2_target, met2);
      env.expect(mht2 == mht2_target, n, "MHT2 against the harness", mht2_target, mht2);
      env.expect(((bits >> 16) & 3) == 1, n, "MET2 threshold bits at and above", 1, (bits >> 16) & 3);
      env.expect(((bits >> 24) & 3) == 1, n, "MHT2 threshold bits at and above", 1, (bits >> 24) & 3);
    }
    ++checked;
  };
  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_JET_THR), 30);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_HT_JET_THR), 30);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_MET2_THR(0)), met2_target);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_MET2_THR(1)), met2_target + 1);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_MHT2_THR(0)), mht2_target);
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_MHT2_THR(1)), mht2_target + 1);
  });
  env.run_crossings(350);
  env.finish();
  env.expect(checked >= 40, 0, "jet records checked against the generator", 40, checked);
}

// jet_extremes
// two 4x4 super-tower blocks per crossing, sixteen columns apart. the middle 2x2 of a block is
// above the rest and one edge row or column is at most the outer level, so that a half of the
// window can pass 32767 while the window stays below the clamp.
void test_jet_extremes(Env& env) {
  random_skews(env, 0, 12);
  Gen& g = env.gen;
  static const unsigned kGains[4] = {64, 100, 160, 255};
  const unsigned em_gain = kGains[env.opt.seed % 4], had_gain = kGains[(env.opt.seed + 1) % 4];
  const unsigned density = g.uniform(0, 255);
  const unsigned pu = 64 * density / 16;   // every window lies inside the grid, and every bin has this density
  const unsigned thr[4] = {16384, 32768, 49152, 65535};
  auto tower = [&](unsigned e, unsigned h) {
    return std::min(decode(e) * em_gain / 64, 1023u) + std::min(decode(h) * had_gain / 64, 1023u);
  };

  struct Want {
    int eta, phi;
    unsigned et;
    bool wide_half;   // a half of the window above 32767
    bool clamped;     // window less pile-up above 65535
  };
  std::map<uint64_t, std::vector<Want>> wants;
  env.generator = [&](Event& ev, uint64_t n) {
    int col = static_cast<int>(g.uniform(0, 31));
    std::vector<Want>& w = wants[n];
    for (int b = 0; b < 2; ++b) {
      int row = static_cast<int>(g.uniform(0, 6));
      col = (col + 16 * b) % 32;
      // codes of the outer, middle and edge towers
      unsigned lo_e, lo_h, hi_e, hi_h;
      do {
        lo_e = g.uniform(64, 255), lo_h = g.uniform(64, 255), hi_e = g.uniform(64, 255), hi_h = g.uniform(64, 255);
      } while (tower(hi_e, hi_h) <= tower(lo_e, lo_h));
      unsigned pick = g.uniform(0, 2), side = g.uniform(0, 3);
      unsigned edge_e = pick == 0 ? 0 : pick == 1 ? g.uniform(0, lo_e) : lo_e;
      unsigned edge_h = pick == 0 ? 0 : pick == 1 ? g.uniform(0, lo_h) : lo_h;
      unsigned half[2] = {0, 0};
      for (int a = 0; a < 4; ++a)
        for (int s = 0; s < 4; ++s) {
          bool middle = (a == 1 || a == 2) && (s == 1 || s == 2);
          bool edge = side == 0 ? a == 0 : side == 1 ? a == 3 : side == 2 ? s == 0 : s == 3;
          unsigned e = middle ? hi_e : edge ? edge_e : lo_e, h = middle ? hi_h : edge ? edge_h : lo_h;
          for (int q = 0; q < 4; ++q) {
            int r = 2 * (row + a) + q / 2, c = (2 * (col + s) + q % 2) % kColumns;
            ev.em[r][c] = static_cast<uint8_t>(e);
            ev.had[r][c] = static_cast<uint8_t>(h);
          }
          half[s / 2] += 4 * tower(e, h);
        }
      unsigned window = half[0] + half[1], net = window - std::min(window, pu);
      w.push_back({row + 2, (col + 1) % 32, std::min(net, 65535u), std::max(half[0], half[1]) > 32767, net > 65535});
    }
  };

  int checked = 0, wide_half = 0, wide_half_unclamped = 0, clamped = 0;
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    auto it = wants.find(n);
    if (it == wants.end()) return;
    std::map<std::pair<int, int>, unsigned> got;
    for (int i = 0; i < 12; ++i) {
      uint32_t e = jet_entry(r, i);
      if (e >> 31) got[jet_position(e)] = e & 0xFFFF;
    }
    env.expect(got.size() == 2, n, "jets in the record (generator truth)", 2, got.size());
    unsigned ht = 0;
    for (const Want& w : it->second) {
      auto j = got.find({w.eta, w.phi});
      std::string where = " at row " + std::to_string(w.eta) + " column " + std::to_string(w.phi);
      env.expect(j != got.end(), n, "jet" + where + " (generator truth)", 1, 0);
      if (j != got.end()) env.expect(j->second == w.et, n, "jet ET" + where + " (generator truth)", w.et, j->second);
      ht += w.et;
      wide_half += w.wide_half;
      wide_half_unclamped += w.wide_half && !w.clamped;
      clamped += w.clamped;
    }
    env.expect((r[21] >> 32) == ht, n, "HT against the generator", ht, r[21] >> 32);
    ++checked;
  };
  env.start([&] {
    env.menu_accept_all();
    for (unsigned r = 0; r < EUL_NUM_RINGS; ++r)
      env.write_ok(EUL_SHADOW(EUL_BANK_CAL_GAIN(r)), em_gain | had_gain << 8);
    for (unsigned q = 0; q < 4; ++q) env.write_ok(EUL_SHADOW(EUL_BANK_JET_PU_DENSITY(q)), density * 0x01010101u);
    // one algorithm per jet threshold, so the leading jet of every crossing reaches l1a_algo_o
    for (int k = 0; k < 4; ++k) {
      env.write_cond(k + 1, cond_count(jet, thr[k], 0, 9, 0, 1));
      env.write_algo(k + 1, {k + 1, k + 1, k + 1, k + 1}, 127, kFirstOnly, 256);
    }
    env.write_mask(0x1F);
  });
  env.run_crossings(200);
  env.finish();
  std::printf("gains %u/%u, pile-up %u: %d records, %d jets with a half above 32767 (%d unclamped), %d clamped\n",
              em_gain, had_gain, pu, checked, wide_half, wide_half_unclamped, clamped);
  env.expect(checked >= 40, 0, "jet records checked against the generator", 40, checked);
  env.expect(wide_half >= 20, 0, "jets with a half of the window above 32767", 20, wide_half);
  env.expect(wide_half_unclamped >= 5, 0, "of those, jets below the clamp", 5, wide_half_unclamped);
  env.expect(clamped >= 5, 0, "jets at the clamp", 5, clamped);
}

// muons
void test_muons(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t n) {
    Gen& g = env.gen;
    g.pileup(ev, 0.03, 4);
    int a = static_cast<int>(n % 4), b = (a + 1) % 4;
    unsigned eta = g.uniform(0, 79), phi = g.uniform(0, 255);
    // a near copy on the next lane, sometimes with an equal code
    g.muon(ev, 4 * a + static_cast<int>(g.uniform(0, 3)), eta, phi, g.uniform(0, 511), g.uniform(0, 15));
    g.muon(ev, 4 * b + static_cast<int>(g.uniform(0, 3)), std::min(eta + g.uniform(0, 3), 79u),
           (phi + g.uniform(0, 4) + 254) % 256, g.chance(0.5) ? ev.muons[0].pt : g.uniform(0, 511), g.uniform(0, 15));
    // grid edges
    const unsigned edge_eta[2] = {0, 79}, edge_phi[2] = {0, 255};
    int slot = static_cast<int>(g.uniform(0, 15));
    if (!ev.muons[slot].valid)
      g.muon(ev, slot, edge_eta[g.uniform(0, 1)], edge_phi[g.uniform(0, 1)], g.uniform(0, 511), g.uniform(0, 15));
    // a deposit next to some muon, so isolation changes crossing by crossing
    for (int i = 0; i < kMuons; ++i)
      if (ev.muons[i].valid && g.chance(0.5)) {
        int row = std::min(static_cast<int>(ev.muons[i].eta / 8) + static_cast<int>(g.uniform(0, 2)) - 1, 9);
        int col = static_cast<int>(ev.muons[i].phi / 8) + static_cast<int>(g.uniform(0, 2)) - 1;
        g.supertower(ev, std::max(row, 0), (col + 32) % 32, g.uniform(10, 150));
        break;
      }
  };
  env.start([&] {
    env.menu_accept_all();
    for (unsigned t = 0; t < 4; ++t) env.write_ok(EUL_SHADOW(EUL_BANK_MUO_PT_THR(t)), 50 + 120 * t);
    env.write_ok(EUL_SHADOW(EUL_BANK_MUO_DUP), (3u << 8) | 3u);
    env.write_ok(EUL_SHADOW(EUL_BANK_MUO_ISO_THR), 60);
  });
  int dups = 0, isolated = 0, not_isolated = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event*) {
    for (auto& m : x.muons)
      if (m.duplicate) ++dups;
    for (auto& m : x.lists.mu)
      if (m.valid) (m.isolated ? isolated : not_isolated)++;
  };
  env.run_crossings(300);
  env.finish();
  env.expect(dups >= 50, 0, "duplicates removed", 50, dups);
  env.expect(isolated >= 50 && not_isolated >= 50, 0, "isolated and non-isolated muons", 50,
             std::min(isolated, not_isolated));
}

// menus
void test_menus(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev, 0.06); };
  const uint32_t prescales[6] = {1, 256, 384, 640, 1000, 256 * 7 + 13};
  env.start([&] {
    standard_thresholds(env);
    env.write_cond(0, 3);
    env.write_cond(1, cond_count(egamma, 25, 2, 17, 0x3, 1));
    env.write_cond(2, cond_count(jet, 30, 1, 8, 0, 1));
    env.write_cond(3, cond_count(muon, 20, 10, 70, 0x10 | 2, 1));
    env.write_cond(4, cond_sum(2));
    env.write_cond(5, cond_sum(9));
    env.write_cond(6, cond_sum(17));
    env.write_cond(7, cond_count(egamma, 40, 0, 19, 0x2, 1));
    env.write_cond(8, 6);   // reserved type, false
    // prescaled "always" algorithms 0..5
    for (int a = 0; a < 6; ++a) env.write_algo(a, {0, 0, 0, 0}, 127, kFirstOnly, prescales[a]);
    // truth tables with vetoes
    env.write_algo(6, {1, 2, 3, 4}, 7, truth_table([](bool a, bool b, bool c, bool d, bool v) {
                     return (a && b) || (c != d) ? !v : false;
                   }), 256);
    env.write_algo(7, {5, 6, 1, 3}, 2, truth_table([](bool a, bool b, bool c, bool, bool v) {
                     return (a || b) && !c && !v;
                   }), 256);
    env.write_algo(8, {8, 8, 8, 8}, 127, 0xFFFFFFFFu & ~1u, 256);
    env.write_algo(9, {0, 0, 0, 0}, 0, 0xFFFFFFFFu, 256);   // vetoed by its own condition, still true
    env.write_algo(10, {0, 0, 0, 0}, 127, kFirstOnly, 0);  // P = 0 never passes
    env.write_algo(11, {0, 0, 0, 0}, 127, kFirstOnly, 256); // masked off
    env.write_mask(0x7FFull);
    env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(0)), (2u << 16) | 3u);
    env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(1)), (5u << 16) | 40u);
    env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(2)), (55u << 16) | 511u);
  });
  auto check_counts = [&](size_t from, size_t to, const std::string& phase) {
    uint64_t pass[12] = {};
    for (size_t i = from; i < to; ++i)
      for (int a = 0; a < 12; ++a) pass[a] += (env.decisions[i].algo >> a) & 1u;
    uint64_t enabled = pass[1];
    for (int a = 0; a < 6; ++a) {
      uint32_t p = std::max<uint32_t>(prescales[a], 256);
      uint64_t want = enabled * 256 / p;
      env.expect(pass[a] == want, 0, phase + " prescaled count of algorithm " + std::to_string(a), want, pass[a]);
    }
    env.expect(pass[10] == 0, 0, phase + " passes with P = 0", 0, pass[10]);
    env.expect(pass[11] == 0, 0, phase + " passes of a masked algorithm", 0, pass[11]);
    env.expect(enabled >= 200, 0, phase + " crossings with trigger-enable", 200, enabled);
  };
  env.run_crossings(400);

  // clear prescalers and counters while a resync holds every algorithm idle
  env.resync_pulse(env.next_grid(env.now() + 1, 0), 1);
  env.run_crossings(14);
  size_t idle_from = env.decisions.size();
  ApbResult clear = env.write(EUL_REG_CTRL, EUL_CTRL_PS_CLEAR | EUL_CTRL_CNT_CLEAR);
  env.expect(!clear.err, 0, "CTRL write pslverr_o", 0, 1);
  env.run(4);
  expect_reg(env, EUL_REG_EVENT_CNT, ~0u, 0, "EVENT_CNT after CNT_CLEAR");
  expect_reg(env, EUL_REG_DEAD_CNT, ~0u, 0, "DEAD_CNT after CNT_CLEAR");
  env.marker_next(0, 1);
  env.run_crossings(400);
  env.finish();
  env.expect(env.vetoes_rule >= 10, 0, "accepts vetoed by a rule", 10, env.vetoes_rule);
  check_counts(0, idle_from, "before the clear:");
  check_counts(idle_from, env.decisions.size(), "after the clear:");
}

// daq
void test_daq(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] { env.menu_accept_all(); });
  env.ready = Ready::half;
  env.run_crossings(200);

  // a long stall fills the derandomizer to six
  env.ready = Ready::stalled;
  env.run_crossings(60);
  expect_reg(env, EUL_REG_STATUS, EUL_STATUS_RECORDS_MASK | EUL_STATUS_DERAND_BUSY,
             (6u << EUL_STATUS_RECORDS_SHIFT) | EUL_STATUS_DERAND_BUSY, "STATUS with the stream stalled");
  env.expect(env.held() == 6, 0, "records held with the stream stalled", 6, env.held());
  env.ready = Ready::random;
  env.ready_p = 0.2;
  env.run_crossings(100);

  // the busy pin vetoes in windows
  env.ready = Ready::always;
  uint64_t from = env.now();
  env.busy = [from](uint64_t e) { return ((e - from) / 37) % 3 == 1; };
  env.run_crossings(150);
  env.busy = nullptr;
  for (int i = 0; i < 5; ++i) {
    uint64_t s = env.now() + env.gen.uniform(0, 50);
    env.stalls.push_back({s, s + env.gen.uniform(100, 600)});
  }
  env.ready = Ready::half;
  env.run_crossings(250);
  env.finish();
  env.expect(env.vetoes_busy >= 10, 0, "accepts vetoed by daq_busy_i", 10, env.vetoes_busy);
  env.expect(env.vetoes_held >= 10, 0, "accepts vetoed with six records held", 10, env.vetoes_held);
}

// swap
void test_swap(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] {
    standard_thresholds(env);
    small_menu(env);
  });
  expect_reg(env, EUL_REG_STATUS, EUL_STATUS_ACTIVE_BANK | EUL_STATUS_SWAP_PENDING, 1, "STATUS after the first swap");
  env.expect(env.read(EUL_ACTIVE(EUL_BANK_GDL_MASK0)).rdata == 0x1F, 0, "active GDL_MASK0", 0x1F,
             env.read(EUL_ACTIVE(EUL_BANK_GDL_MASK0)).rdata);

  // one field changes in the copy, then the second swap
  env.write_ok(EUL_TBL_GDL_ALGO_WORD(EUL_GDL_ALGO_INDEX(0, EUL_GDL_ALGO_PRESCALE)), 256 * 2);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  ApbResult blocked = env.write(EUL_SHADOW(EUL_BANK_JET_THR), 99);
  env.expect(blocked.err, 0, "shadow write during a pending swap", 1, blocked.err);
  ApbResult table = env.read(env.cond_addr(0, 0));
  env.expect(table.err, 0, "table read during a pending swap", 1, table.err);
  expect_reg(env, EUL_REG_STATUS, EUL_STATUS_SWAP_PENDING, EUL_STATUS_SWAP_PENDING, "swap pending");
  // the marker at a chosen phase: the swap takes effect at its crossing
  env.marker_next(static_cast<int>(env.gen.uniform(0, 9)), 1);
  env.run_crossings(20);
  expect_reg(env, EUL_REG_STATUS, EUL_STATUS_ACTIVE_BANK | EUL_STATUS_SWAP_PENDING, 0, "STATUS after the second swap");
  // the first swap's configuration is kept apart from the one field
  expect_reg(env, EUL_ACTIVE(EUL_BANK_GDL_MASK0), ~0u, 0x1F, "active GDL_MASK0 after the second swap");
  expect_reg(env, EUL_ACTIVE(EUL_BANK_JET_THR), ~0u, 20, "active JET_THR after the second swap");
  for (unsigned t = 0; t < 4; ++t)
    expect_reg(env, EUL_ACTIVE(EUL_BANK_MUO_PT_THR(t)), ~0u, 20 + 100 * t, "active MUO_PT_THR");
  expect_reg(env, EUL_TBL_GDL_ALGO_WORD(EUL_GDL_ALGO_INDEX(0, EUL_GDL_ALGO_PRESCALE)), ~0u, 512,
             "prescale in the shadow copy");

  // the whole shadow bank is a copy of the active one, against the harness's own image
  const BankCfg& image = env.mirror(env.shadow_bank());
  auto read_table = [&](uint32_t base, uint32_t words, const uint32_t* want, const char* name) {
    for (uint32_t w = 0; w < words; ++w) {
      ApbResult r = env.read(base + 4 * w);
      env.expect(!r.err && r.rdata == want[w], 0, std::string(name) + " word " + std::to_string(w) + " in the copy",
                 want[w], r.rdata);
    }
  };
  read_table(EUL_TBL_CAL_MASK, EUL_TBL_CAL_MASK_WORDS, image.cal_mask.data(), "CAL_MASK");
  read_table(EUL_TBL_CAL_PU, EUL_TBL_CAL_PU_WORDS, image.cal_pu.data(), "CAL_PU");
  read_table(EUL_TBL_GDL_COND, env.cond_table_words(), image.gdl_cond.data(), "GDL_COND");
  read_table(EUL_TBL_GDL_ALGO, EUL_TBL_GDL_ALGO_WORDS, image.gdl_algo.data(), "GDL_ALGO");
  for (uint32_t off = 0; off < 0x200; off += 4) {
    ApbResult shadow = env.read(EUL_SHADOW(off));
    ApbResult active = env.read(EUL_ACTIVE(off));
    if (shadow.err || active.err) continue;
    env.expect(shadow.rdata == active.rdata, 0, "shadow register " + std::to_string(off) + " against the active one",
               active.rdata, shadow.rdata);
  }
  expect_reg(env, env.cond_addr(1, 0), ~0u,
             static_cast<uint32_t>(cond_count(egamma, 30, 0, 19, 0x7, 1)), "condition 1 in the shadow copy");
  env.run_crossings(100);

  // a further SWAP write while pending is ignored
  env.write_ok(EUL_SHADOW(EUL_BANK_JET_THR), 25);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.write(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.marker_next(0, 1);
  env.run_crossings(20);
  expect_reg(env, EUL_REG_STATUS, EUL_STATUS_ACTIVE_BANK | EUL_STATUS_SWAP_PENDING, 1, "STATUS after the third swap");
  expect_reg(env, EUL_ACTIVE(EUL_BANK_JET_THR), ~0u, 25, "active JET_THR after the third swap");
  env.run_crossings(60);
  env.finish();
}

// reset
void test_reset(Env& env) {
  random_skews(env, 0, 12);

  // reset values, PSLVERR for unmapped and read-only addresses
  env.reset(4);
  struct Reg {
    uint32_t addr, value;
  };
  const Reg globals[] = {{EUL_REG_ID, EUL_RST_ID},           {EUL_REG_CTRL, 0},
                         {EUL_REG_EVENTS, EUL_RST_EVENTS},   {EUL_REG_XING, EUL_RST_XING},
                         {EUL_REG_ORBIT, EUL_RST_ORBIT},     {EUL_REG_EVENT_CNT, EUL_RST_EVENT_CNT},
                         {EUL_REG_DEAD_CNT, EUL_RST_DEAD_CNT}, {EUL_REG_LANE_EN0, EUL_RST_LANE_EN0},
                         {EUL_REG_LANE_EN1, EUL_RST_LANE_EN1}, {EUL_REG_LANE_EN2, EUL_RST_LANE_EN2},
                         {EUL_REG_LANE_LOCK0, 0},            {EUL_REG_LANE_ERR0, 0},
                         {EUL_REG_LANE_MASK2, 0},            {EUL_REG_LANE_STAT(75), 0}};
  for (auto& g : globals) expect_reg(env, g.addr, ~0u, g.value, "reset value of " + std::to_string(g.addr));
  BankCfg defaults;
  int bank_regs = 0;
  for (uint32_t off = 0; off < 0x200; off += 4) {
    uint32_t want = defaults.regs[off / 4];
    for (uint32_t base : {EUL_SHADOW_BASE, EUL_ACTIVE_BASE}) {
      ApbResult r = env.read(base + off);
      if (!r.err) {
        ++bank_regs;
        env.expect(r.rdata == want, 0, "bank reset value at " + std::to_string(base + off), want, r.rdata);
      }
    }
  }
  env.expect(bank_regs == 2 * 79, 0, "bank registers that answered", 2 * 79, bank_regs);
  std::vector<uint32_t> unmapped = {0x005C, 0x0060, 0x0230, 0x0FFC, 0x1300, 0x1FFC, 0x2300, 0x3000,
                                    0x4140, 0x5200, 0x7C00, 0x8200, 0xFFFC};
  for (uint32_t a : unmapped) {
    env.expect(env.read(a).err, 0, "PSLVERR reading unmapped " + std::to_string(a), 1, 0);
    env.expect(env.write(a, 0x1234).err, 0, "PSLVERR writing unmapped " + std::to_string(a), 1, 0);
  }
  const uint32_t read_only[] = {EUL_REG_ID, EUL_REG_STATUS, EUL_REG_XING, EUL_REG_ORBIT, EUL_REG_EVENT_CNT,
                                EUL_REG_DEAD_CNT, EUL_REG_LANE_LOCK1, EUL_REG_LANE_MASK0, EUL_REG_LANE_STAT(3),
                                EUL_ACTIVE(EUL_BANK_JET_THR), EUL_ACTIVE(EUL_BANK_CAL_GAIN(4))};
  for (uint32_t a : read_only) env.expect(env.write(a, 0).err, 0, "PSLVERR writing read-only " + std::to_string(a), 1, 0);
  env.expect(env.write(EUL_TBL_GDL_COND_WORD(3), 1, 0x3).err, 0, "PSLVERR on a table write with partial strobes", 1,
             0);

  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.menu_accept_all();
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.marker_next(0, 1);
  env.run_crossings(40);

  // reset in mid-traffic; in the first cycle the block samples after it come
  // a strobe, a marker, an APB setup, a ready stream and word 0 of lane 0
  for (int round = 0; round < 3; ++round) {
    env.ready = Ready::half;
    env.run(env.gen.uniform(50, 400));
    env.set_reset(true);
    uint64_t first = env.next_grid(env.now() + 2 + env.gen.uniform(1, 6), 0);
    env.run_to(first - 2);
    env.set_reset(false);
    env.skew[0] = 0;
    env.orbit_pulse(first, 1);
    env.ready = Ready::always;
    env.run_to(first);
    ApbResult id = env.read(EUL_REG_ID);
    env.expect(id.setup == first, 0, "APB setup in the first cycle after reset", first, id.setup);
    env.expect(id.rdata == EUL_ID_VALUE, 0, "ID in the first cycle after reset", EUL_ID_VALUE, id.rdata);
    env.run_crossings(3);
    expect_reg(env, EUL_REG_LANE_STAT(0), EUL_LANE_STAT_LOCKED | EUL_LANE_STAT_SKEW_MASK, EUL_LANE_STAT_LOCKED,
               "lane 0 locked on the frame of the first cycle");
    env.menu_accept_all();
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    env.marker_next(0, 1);
    env.run_crossings(30);
    expect_locked(env, "after a reset in mid-traffic");
    env.expect(env.decisions.back().cycle + 10 >= env.now(), 0, "decisions after the reset", 1, 0);
  }
  env.finish();
}

// soak: everything at once, at random times
void test_soak(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev, 0.02 + 0.02 * env.gen.uniform(0, 5)); };
  env.start([&] {
    standard_thresholds(env);
    small_menu(env);
    env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(0)), (3u << 16) | 20u);
  });
  env.ready = Ready::random;
  env.ready_p = 0.7;
  for (int round = 0; round < 12; ++round) {
    Gen& g = env.gen;
    switch (g.uniform(0, 6)) {
      case 0: {  // a lane error and its clear
        int lane = static_cast<int>(g.uniform(0, kLanes - 1));
        FrameFault f;
        switch (g.uniform(0, 3)) {
          case 0: f.crc = true; break;
          case 1: f.slip = true; break;
          case 2: f.no_start = true; break;
          default: f.valid_drop = static_cast<int>(g.uniform(0, 9)); break;
        }
        env.faults[{env.grid_index(env.next_grid(env.now() + 20)), lane}] = f;
        env.run_crossings(g.uniform(3, 20));
        env.write(EUL_REG_LANE_ERR(EUL_LANE_WORD(lane)), EUL_LANE_BIT(lane));
        break;
      }
      case 1:  // a marker at any phase
        env.marker_next(static_cast<int>(g.uniform(0, 9)), static_cast<int>(g.uniform(1, 14)));
        break;
      case 2:  // a busy window
      {
        uint64_t from = env.now(), to = env.now() + g.uniform(10, 300);
        env.busy = [from, to](uint64_t e) { return e >= from && e < to; };
        break;
      }
      case 3:  // a stall
      {
        uint64_t from = env.now() + g.uniform(0, 50);
        env.stalls.push_back({from, from + g.uniform(20, 400)});
        break;
      }
      case 6: {  // a lane switched off for a while
        int lane = static_cast<int>(g.uniform(0, kLanes - 1));
        int w = EUL_LANE_WORD(lane);
        env.write(EUL_REG_LANE_EN(w), lanes_all(w) & ~EUL_LANE_BIT(lane));
        env.run_crossings(g.uniform(2, 20));
        env.write(EUL_REG_LANE_EN(w), lanes_all(w));
        break;
      }
      case 4:  // a configuration change through a swap
        env.write(EUL_SHADOW(EUL_BANK_JET_THR), g.uniform(10, 60));
        env.write(EUL_TBL_GDL_ALGO_WORD(EUL_GDL_ALGO_INDEX(0, EUL_GDL_ALGO_PRESCALE)), g.uniform(256, 2048));
        env.write(EUL_REG_CTRL, EUL_CTRL_SWAP);
        env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
        break;
      default:  // a resync and the marker that ends its guard
        env.resync_pulse(env.now() + g.uniform(1, 10), 1);
        env.run_crossings(3);
        env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
        break;
    }
    env.run_crossings(g.uniform(20, 80));
  }
  env.finish();
}

}  // namespace

void test_rates(Env& env);
void test_pairs(Env& env);
void test_pair_menus(Env& env);
void test_swap_window(Env& env);
void test_trig_en_rise(Env& env);
void test_twin_marker(Env& env);
void test_orbit_wrap_lock(Env& env);
void test_trk_window_edges(Env& env);
void test_trk_vertex_iso(Env& env);
void test_csr_lane_words(Env& env);
void test_rule_swap(Env& env);
void test_trk_vertex(Env& env);
void test_trk_assoc(Env& env);
void test_trk_iso(Env& env);
void test_trk_swap(Env& env);
void test_spy_capture(Env& env);
void test_spy_mixed(Env& env);
void test_spy_limits(Env& env);
void test_spy_first_cycle(Env& env);
void test_spy_round_trip(Env& env);
void test_spy_play_masked(Env& env);
void test_spy_resync(Env& env);
void test_spy_swap(Env& env);
void test_spy_reset(Env& env);
void test_spy_disarm(Env& env);
void test_csr_map(Env& env);
void test_spy_run(Env& env);
void test_spy_window_timing(Env& env);
void test_daq_rate(Env& env);
void test_daq_rule_rate(Env& env);

const std::vector<TestCase>& tests() {
  static const std::vector<TestCase> list = {
      {"smoke", test_smoke},
      {"skew_sweep", test_skew_sweep},
      {"lane_errors", test_lane_errors},
      {"r11_track_crc", test_r11_track_crc},
      {"r4_startup_resync", test_r4_startup_resync},
      {"r3_marker_phase", test_r3_marker_phase},
      {"false_lock", test_false_lock},
      {"continuous_lock", test_continuous_lock},
      {"twin_marker", test_twin_marker},
      {"orbit_wrap_lock", test_orbit_wrap_lock},
      {"cal_tables", test_cal_tables},
      {"eg_efficiency", test_eg_efficiency},
      {"eg_corners", test_eg_corners},
      {"jets", test_jets},
      {"jet_extremes", test_jet_extremes},
      {"muons", test_muons},
      {"menus", test_menus},
      {"daq", test_daq},
      {"swap", test_swap},
      {"reset", test_reset},
      {"soak", test_soak},
      {"rates", test_rates},
      {"pairs", test_pairs},
      {"pair_menus", test_pair_menus},
      {"swap_window", test_swap_window},
      {"trig_en_rise", test_trig_en_rise},
      {"cover_pileup_clamp", test_cover_pileup_clamp},
      {"cover_phase_marks", test_cover_phase_marks},
      {"cover_swap_busy", test_cover_swap_busy},
      {"cover_rules", test_cover_rules},
      {"cover_tracks_window", test_cover_tracks_window},
      {"trk_window_edges", test_trk_window_edges},
      {"trk_vertex_iso", test_trk_vertex_iso},
      {"csr_lane_words", test_csr_lane_words},
      {"rule_swap", test_rule_swap},
      {"tau_showers", test_tau_showers},
      {"tau_corners", test_tau_corners},
      {"tau_menus", test_tau_menus},
      {"tau_swap", test_tau_swap},
      {"trk_vertex", test_trk_vertex},
      {"trk_assoc", test_trk_assoc},
      {"trk_iso", test_trk_iso},
      {"trk_swap", test_trk_swap},
      {"bdt_features", test_bdt_features},
      {"bdt_zero_features", test_bdt_zero_features},
      {"bdt_depth", test_bdt_depth},
      {"bdt_extremes", test_bdt_extremes},
      {"bdt_score_cond", test_bdt_score_cond},
      {"bdt_menu", test_bdt_menu},
      {"bdt_random", test_bdt_random},
      {"bdt_swap", test_bdt_swap},
      {"bdt_table_bound", test_bdt_table_bound},
      {"bdt_reset", test_bdt_reset},
      {"spy_capture", test_spy_capture},
      {"spy_mixed", test_spy_mixed},
      {"spy_limits", test_spy_limits},
      {"spy_first_cycle", test_spy_first_cycle},
      {"spy_round_trip", test_spy_round_trip},
      {"spy_play_masked", test_spy_play_masked},
      {"spy_resync", test_spy_resync},
      {"spy_swap", test_spy_swap},
      {"spy_reset", test_spy_reset},
      {"spy_disarm", test_spy_disarm},
      {"csr_map", test_csr_map},
      {"spy_run", test_spy_run},
      {"spy_window_timing", test_spy_window_timing},
      {"daq_rate", test_daq_rate},
      {"daq_rule_rate", test_daq_rule_rate},
  };
  return list;
}

}  // namespace tb
