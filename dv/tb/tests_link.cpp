#include <string>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

uint32_t lanes_all_but(int lane) {
  uint32_t all = EUL_LANE_WORD(lane) < 2 ? 0xFFFFFFFFu : EUL_LANE_EN2_MASK;
  return all & ~EUL_LANE_BIT(lane);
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

}  // namespace tb
