#include <algorithm>
#include <numeric>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

uint32_t lanes_all(int word) { return word < 2 ? 0xFFFFFFFFu : EUL_LANE_EN2_MASK; }

uint32_t lanes_all_but(int lane) { return lanes_all(EUL_LANE_WORD(lane)) & ~EUL_LANE_BIT(lane); }

uint32_t read_reg(Env& env, uint32_t addr, const std::string& what) {
  ApbResult r = env.read(addr);
  env.expect(!r.err, 0, what + " pslverr_o", 0, 1);
  return r.rdata;
}

void expect_reg(Env& env, uint32_t addr, uint32_t want, const std::string& what) {
  uint32_t got = read_reg(env, addr, what);
  env.expect(got == want, 0, what, want, got);
}

// about half of the lanes at skews 10 to 12, and every skew from 0 to 12 on some lane
void split_skews(Env& env) {
  Gen& g = env.gen;
  for (int l = 0; l < kLanes; ++l)
    env.skew[l] = g.chance(0.5) ? static_cast<int>(g.uniform(10, 12)) : static_cast<int>(g.uniform(0, 9));
  std::vector<int> order(kLanes);
  std::iota(order.begin(), order.end(), 0);
  for (int i = kLanes - 1; i > 0; --i) std::swap(order[i], order[g.uniform(0, static_cast<unsigned>(i))]);
  for (int s = 0; s <= 12; ++s) env.skew[order[s]] = s;
}

// lock state read during the hunt, which the scoreboard compares with the model
int poll_locks(Env& env, uint64_t until) {
  int reads = 0;
  while (env.now() < until) {
    for (int w = 0; w < 3; ++w)
      read_reg(env, EUL_REG_LANE_LOCK(w), "LANE_LOCK" + std::to_string(w) + " during the hunt");
    read_reg(env, EUL_REG_STATUS, "STATUS during the hunt");
    reads += 4;
  }
  return reads;
}

void expect_dropped(Env& env, const std::string& when) {
  for (int w = 0; w < 3; ++w) expect_reg(env, EUL_REG_LANE_LOCK(w), 0, "LANE_LOCK" + std::to_string(w) + " " + when);
  for (int l = 0; l < kLanes; ++l)
    env.expect(!env.link().locked(l), 0, "harness lock of lane " + std::to_string(l) + " " + when, 0, 1);
}

// every lane locked at its driven skew in the design and in the harness, with no error, count or mask
void expect_clean_lock(Env& env, const std::string& when) {
  for (int w = 0; w < 3; ++w) {
    std::string n = std::to_string(w) + " " + when;
    expect_reg(env, EUL_REG_LANE_LOCK(w), lanes_all(w), "LANE_LOCK" + n);
    expect_reg(env, EUL_REG_LANE_ERR(w), 0, "LANE_ERR" + n);
    expect_reg(env, EUL_REG_LANE_MASK(w), 0, "LANE_MASK" + n);
  }
  for (int l = 0; l < kLanes; ++l) {
    std::string n = std::to_string(l) + " " + when;
    expect_reg(env, EUL_REG_LANE_STAT(l), static_cast<uint32_t>(env.skew[l]) | EUL_LANE_STAT_LOCKED, "LANE_STAT " + n);
    env.expect(env.link().locked(l), 0, "harness lock of lane " + n, 1, 0);
    env.expect(env.link().skew(l) == env.skew[l], 0, "harness skew of lane " + n, env.skew[l], env.link().skew(l));
  }
  uint32_t status = read_reg(env, EUL_REG_STATUS, "STATUS " + when);
  uint32_t want = EUL_STATUS_TRIG_EN | EUL_STATUS_LINK_READY;
  env.expect((status & want) == want, 0, "STATUS trigger-enable and link ready " + when, want, status & want);
}

bool record_clean(Env& env, const RecordBeats& r, uint64_t n) {
  bool clean = (r[3] & 0xFFF) == 0 && r[4] == 0;
  env.expect(clean, n, "lane errors in the record of grid crossing " + std::to_string(n), 0, 1);
  return clean;
}

// grid indices of the resync and of the markers after it
struct Relock {
  uint64_t resync = 0;
  std::vector<uint64_t> markers;
};

void relock(Env& env, const Relock& plan) {
  uint64_t last_marker = plan.markers.back();
  uint64_t rises_before = env.trig_en_rises;
  uint64_t records_after = 0, first_enabled = ~0ull;
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    record_clean(env, r, n);
    if (n > last_marker) ++records_after;
  };
  env.on_crossing = [&](const eul::CrossingResult& x, const Event*) {
    uint64_t n = env.grid_index(x.tag.start);
    if (n > last_marker && x.tag.trig_en && first_enabled == ~0ull) first_enabled = n;
  };

  uint64_t at = env.grid(plan.resync);
  env.resync_pulse(at, 1);
  for (uint64_t m : plan.markers) env.orbit_pulse(env.grid(m), 1);
  env.run_to(at + 15);
  expect_dropped(env, "after the resync");
  env.run_to(env.grid(plan.markers.front()));
  int polls = poll_locks(env, env.grid(last_marker + 15));
  env.run_to(env.grid(last_marker + 20));
  expect_clean_lock(env, "after the markers");
  env.run_to(env.grid(last_marker + 45));
  expect_clean_lock(env, "at the end");
  env.finish();

  uint64_t decisions = 0;
  for (const SeenDecision& d : env.decisions)
    if (d.n > last_marker) ++decisions;
  uint64_t rises = env.trig_en_rises - rises_before;
  env.note("after the markers: " + std::to_string(decisions) + " decisions, " + std::to_string(records_after) +
           " records, trigger-enable from grid crossing " + std::to_string(first_enabled) + ", " +
           std::to_string(polls) + " reads during the hunt");
  env.expect(polls >= 40, last_marker, "register reads during the hunt", 40, static_cast<uint64_t>(polls));
  env.expect(first_enabled != ~0ull, last_marker, "trigger-enable rises after the markers", 1, 0);
  env.expect(rises >= 1, last_marker, "trigger-enable rises decided by the harness", 1, rises);
  env.expect(decisions >= 40, last_marker, "decisions after the markers", 40, decisions);
  env.expect(records_after >= 10, last_marker, "records of crossings after the markers", 10, records_after);
}

void relock_setup(Env& env) {
  split_skews(env);
  env.continuous = true;
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.on_record = [&](const RecordBeats& r, uint64_t n) { record_clean(env, r, n); };
  env.start([&] {
    standard_thresholds(env);
    env.menu_accept_all();
  });
  expect_clean_lock(env, "after start-up");
}

uint64_t last_marker_seen(Env& env) {
  for (auto it = env.xings.rbegin(); it != env.xings.rend(); ++it)
    if (it->marker) return it->n;
  env.error(0, "start-up marker seen", 1, 0);
  return 0;
}

}  // namespace

// trigger-enable rises after the last lane locks, for every largest skew and marker phase; the harness
// decides every crossing's trigger-enable from its own lane state
void test_trig_en_rise(Env& env) {
  Gen& g = env.gen;
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  uint64_t rises = 0;
  for (int largest = 0; largest <= 12; ++largest) {
    for (int l = 0; l < kLanes; ++l) env.skew[l] = static_cast<int>(g.uniform(0, static_cast<unsigned>(largest)));
    env.skew[g.uniform(0, kLanes - 1)] = largest;
    uint64_t before = env.trig_en_rises;
    env.reset(4);
    env.menu_accept_all();
    // a lane switched off does not hold back readiness
    int off = static_cast<int>(g.uniform(0, kLanes - 1));
    if (g.chance(0.5)) env.write_ok(EUL_REG_LANE_EN(EUL_LANE_WORD(off)), lanes_all_but(off));
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
    env.run_crossings(12);
    // a resync drops the locks, and the next marker brings trigger-enable back
    env.resync_pulse(env.next_grid(env.now() + 1, static_cast<int>(g.uniform(0, 9))), 1);
    env.run_crossings(static_cast<int>(g.uniform(3, 6)));
    env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
    env.run_crossings(20);
    rises += env.trig_en_rises - before;
  }
  env.finish();
  env.expect(rises >= 26, 0, "trigger-enable rises decided by the harness", 26, rises);
}

// markers at two crossings in a row, both numbered 0, after a resync; lanes with skews 10 to 12 lock on
// the frame of the second marker crossing
void test_twin_marker(Env& env) {
  relock_setup(env);
  Relock plan;
  plan.resync = env.grid_index(env.next_grid(env.now() + 1, 0));
  uint64_t m = plan.resync + env.gen.uniform(2, 5);
  plan.markers = {m, m + 1};
  relock(env, plan);
}

// the crossing number wraps from 4095 to 0 at crossing W, and after a resync the marker is applied at
// W + 1, an orbit of 4097 crossings
void test_orbit_wrap_lock(Env& env) {
  relock_setup(env);
  uint64_t wrap = last_marker_seen(env) + 4096;
  int numbered = 0;
  env.on_word0 = [&](const Xing& x) {
    if (x.n != wrap && x.n != wrap + 1) return;
    bool marker = x.n == wrap + 1;
    ++numbered;
    env.expect(x.xnum == 0 && x.marker == marker, x.index, "number and marker of crossing " + std::to_string(x.n),
               marker, (static_cast<uint64_t>(x.xnum) << 1) | x.marker);
  };
  env.run_to(env.grid(wrap - 10));
  Relock plan;
  plan.resync = wrap - env.gen.uniform(1, 5);
  plan.markers = {wrap + 1};
  relock(env, plan);
  env.expect(numbered == 2, wrap, "crossings W and W + 1 seen", 2, static_cast<uint64_t>(numbered));
}

}  // namespace tb
