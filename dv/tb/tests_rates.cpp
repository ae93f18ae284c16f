#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

// prescales of 1 and 2, fractional and large factors, the smallest values that act as 256, and 0
const std::vector<uint32_t> kRatePrescales = {256, 512, 1, 2, 384, 256 * 3 + 77, 1000, 256 * 250 + 3, 0xFFFFFF, 0};

// the block's own algorithm bits give RATE_POST of an unmasked algorithm without the model
uint32_t observed_post(const Env& env, int algo, uint64_t from, uint64_t before) {
  uint32_t n = 0;
  for (const SeenDecision& d : env.decisions)
    if (d.cycle >= from && d.cycle < before) n += static_cast<uint32_t>((d.algo >> algo) & 1u);
  return n;
}

void check_rate(Env& env, int word, uint64_t mask, uint64_t counted_from, const std::string& when) {
  int algo = word / 2;
  ApbResult r = env.read(EUL_RATE_BASE + 4u * static_cast<unsigned>(word));
  env.expect(!r.err, 0, when + " RATE word " + std::to_string(word) + " pslverr_o", 0, 1);
  if (word % 2 && ((mask >> algo) & 1u)) {
    uint32_t want = observed_post(env, algo, counted_from, r.setup);
    env.expect(r.rdata == want, 0, when + " RATE_POST[" + std::to_string(algo) + "] against the L1A stream", want,
               r.rdata);
  }
}

void read_all(Env& env, uint64_t mask, uint64_t counted_from, const std::string& when) {
  for (int word = 0; word < 2 * 64; ++word) check_rate(env, word, mask, counted_from, when);
}

// start an access so that it completes when the grid phase of the completion cycle is phase
ApbResult write_at_phase(Env& env, uint32_t addr, uint32_t data, int phase) {
  env.run_to(env.next_grid(env.now() + 1, (phase + 9) % 10));
  ApbResult r = env.write(addr, data);
  env.expect(env.next_grid(r.done, phase) == r.done, 0, "CTRL write completion phase", static_cast<uint64_t>(phase),
             r.done);
  return r;
}

// the k-th preliminary accept after a clear passes a constant P exactly when floor(k * 256 / P) steps
bool prescale_step(uint64_t k, uint32_t p) { return (k * 256 / p) != ((k - 1) * 256 / p); }

}  // namespace

void test_rates(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev, 0.06); };
  uint64_t mask = 0;
  // algorithm 63 passes every enabled crossing through P = 1000, for the PS_CLEAR boundary
  const int kAlways = 63;
  const uint32_t kAlwaysPrescale = 1000;
  env.start([&] {
    standard_thresholds(env);
    RandomMenu menu;
    menu.conditions = 24;
    menu.algorithms = 60;
    menu.prescales = kRatePrescales;
    mask = random_menu(env, menu);
    env.write_algo(kAlways, {0, 0, 0, 0}, 127, kFirstOnly, kAlwaysPrescale);
    mask |= 1ull << kAlways;
    env.write_mask(mask);
  });
  uint64_t counted_from = 0;

  // reads under traffic at every phase against the L1A stream
  while (env.decisions.size() < 2100) {
    env.run(g.uniform(0, 40));
    check_rate(env, static_cast<int>(g.uniform(0, 127)), mask, counted_from, "under traffic");
  }
  env.expect(env.decisions.size() >= 2000, 0, "crossings before the full read", 2000, env.decisions.size());
  read_all(env, mask, counted_from, "after 2000 crossings");

  // read-only, and readable while a swap is pending
  env.expect(env.write(EUL_RATE_PRE(5), 0).err, 0, "PSLVERR writing RATE_PRE", 1, 0);
  env.expect(env.write(EUL_RATE_POST(63), 0xFFFFFFFFu).err, 0, "PSLVERR writing RATE_POST", 1, 0);
  env.expect(env.read(EUL_RATE_BASE + 4u * EUL_RATE_WORDS).err, 0, "PSLVERR past the rate counters", 1, 0);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  for (int word : {0, 1, 2 * kAlways, 2 * kAlways + 1}) check_rate(env, word, mask, counted_from, "swap pending");
  env.expect(env.read(EUL_TBL_GDL_ALGO_WORD(0)).err, 0, "table read while the swap is pending", 1, 0);
  env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
  env.run_crossings(30);

  // CNT_CLEAR with decisions in flight, the write completing at every phase of the L1A grid
  for (int phase = 0; phase < 10; ++phase) {
    env.run(g.uniform(0, 200));
    ApbResult clear = write_at_phase(env, EUL_REG_CTRL, EUL_CTRL_CNT_CLEAR, phase);
    env.expect(!clear.err, 0, "CNT_CLEAR pslverr_o", 0, 1);
    counted_from = clear.done + 2;
    for (int i = 0; i < 6; ++i) {
      env.run(g.uniform(0, 12));
      check_rate(env, 2 * kAlways + 1, mask, counted_from, "after CNT_CLEAR at phase " + std::to_string(phase));
    }
    // the busy pin holds EVENT_CNT still around the read, whose timing against an increment the
    // model stand-in of the self-run cannot match
    uint64_t quiet = env.now();
    env.busy = [quiet](uint64_t e) { return e >= quiet && e < quiet + 30; };
    env.run(12);
    ApbResult events = env.read(EUL_REG_EVENT_CNT);
    env.expect(!events.err, 0, "EVENT_CNT pslverr_o", 0, 1);
    env.busy = nullptr;
    env.run_crossings(g.uniform(5, 30));
    check_rate(env, static_cast<int>(g.uniform(0, 127)), mask, counted_from, "later");
  }

  // PS_CLEAR with decisions in flight; the scoreboard checks every crossing against the model, and the
  // always-on algorithm restarts its pattern at the first L1A in c + 14 or later
  for (int phase = 0; phase < 10; ++phase) {
    env.run(g.uniform(0, 200));
    ApbResult clear = write_at_phase(env, EUL_REG_CTRL, EUL_CTRL_PS_CLEAR, (phase * 3) % 10);
    env.expect(!clear.err, 0, "PS_CLEAR pslverr_o", 0, 1);
    size_t from = env.decisions.size();
    env.run_crossings(40);
    uint64_t k = 0;
    bool ok = true;
    for (size_t i = from; i < env.decisions.size(); ++i) {
      const SeenDecision& d = env.decisions[i];
      if (d.cycle < clear.done + 14) continue;
      ++k;
      if (((d.algo >> kAlways) & 1u) != prescale_step(k, kAlwaysPrescale)) ok = false;
    }
    env.expect(k > 30 && ok, 0, "prescaler pattern from the first L1A in c + 14 at phase " + std::to_string(phase), 1,
               ok);
  }
  // both at once
  ApbResult both = write_at_phase(env, EUL_REG_CTRL, EUL_CTRL_CNT_CLEAR | EUL_CTRL_PS_CLEAR, 6);
  counted_from = both.done + 2;
  env.run_crossings(200);
  read_all(env, mask, counted_from, "after both clears");

  // reset in mid-traffic, a rate read in the first cycle after it ends
  for (int round = 0; round < 2; ++round) {
    env.run(g.uniform(50, 400));
    env.set_reset(true);
    uint64_t first = env.next_grid(env.now() + 2 + g.uniform(1, 6), 0);
    env.run_to(first - 2);
    env.set_reset(false);
    env.run_to(first);
    int word = static_cast<int>(g.uniform(0, 127));
    ApbResult r = env.read(EUL_RATE_BASE + 4u * static_cast<unsigned>(word));
    env.expect(r.setup == first, 0, "rate read set up in the first cycle after reset", first, r.setup);
    env.expect(!r.err && r.rdata == 0, 0, "rate counter cleared by the reset", 0, r.rdata);
    env.expect(r.done - r.setup <= kTableBound, 0, "rate read after reset within the bound", kTableBound,
               r.done - r.setup);
    ApbResult status = env.read(EUL_REG_STATUS);
    env.expect(!status.err, 0, "STATUS after reset", 0, 1);
    mask = 0;
    env.write_algo(kAlways, {0, 0, 0, 0}, 127, kFirstOnly, kAlwaysPrescale);
    env.write_cond(0, 3);
    mask = 1ull << kAlways;
    env.write_mask(mask);
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    env.marker_next(0, 1);
    counted_from = first;
    env.run_crossings(60);
    read_all(env, mask, counted_from, "after reset");
  }
  env.finish();
}

}  // namespace tb
