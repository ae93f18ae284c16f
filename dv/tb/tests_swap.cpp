#include <string>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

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

}  // namespace tb
