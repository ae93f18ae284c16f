#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

constexpr uint64_t kWatchCrossings = 300;
constexpr uint64_t kFillCrossings = 60;
constexpr uint64_t kRecordCycles = kRecordBeats + 1;

struct RateCount {
  uint64_t records = 0;
  uint64_t idle = 0;
  uint64_t worst_gap = 0, late = 0;
  uint64_t longest_run = 0;
  uint64_t decisions = 0, accepts = 0;
  uint64_t vetoes_held = 0, vetoes_rule = 0;
  uint64_t waiting = 0, due = 0;
  uint64_t unwaited = 0, worst_start = 0;
};

// every algorithm fires on every crossing, none is masked and every rule is off
void rate_menu(Env& env) {
  env.write_cond(0, EUL_GDL_COND_TRUE);
  env.write_cond(1, EUL_GDL_COND_FALSE);
  for (int a = 0; a < eul::kNumAlgos; ++a) env.write_algo(a, {0, 0, 0, 0}, 1, 0xFFFFu, 256);
  env.write_mask(~0ull);
  for (unsigned r = 0; r < EUL_NUM_RULES; ++r) env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(r)), 0);
}

uint64_t accepts_in(const Env& env) {
  uint64_t count = 0;
  for (auto& d : env.decisions) count += d.accept;
  return count;
}

// crossing of record k, counted from the last reset
uint64_t record_crossing(const Env& env, uint64_t k) {
  for (auto& d : env.decisions)
    if (d.accept && k-- == 0) return d.index;
  return 0;
}

void rate_start(Env& env) {
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] { rate_menu(env); });
  const Xing& latest = env.xings.back();
  env.expect(latest.trig_en_low && latest.trig_en_high, latest.index, "trigger-enable after start-up", 1, 0);
}

void wait_full(Env& env, const std::string& name) {
  uint64_t limit = env.now() + 10 * kFillCrossings;
  while (env.held() < eul::kMaxHeld) {
    if (env.now() >= limit) {
      env.error(0, name + ": records held within " + std::to_string(kFillCrossings) + " crossings",
                eul::kMaxHeld, env.held());
      throw Failure(name + ": the derandomizer never held six records");
    }
    env.step();
  }
}

// rule 0 of the new bank decides from the returned edge on
void swap_rule(Env& env, uint32_t rule, const std::string& name) {
  uint64_t limit = env.now() + 400;
  while (env.read(EUL_REG_STATUS).rdata & EUL_STATUS_SWAP_PENDING)
    if (env.now() >= limit) throw Failure(name + ": swap still pending");

  int bank = env.xings.back().bank;
  env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(0)), rule);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.marker_next(static_cast<int>(env.gen.uniform(0, 9)), 1);
  limit = env.now() + 100;
  while (env.xings.back().bank == bank) {
    if (env.now() >= limit) throw Failure(name + ": rule bank not active after the marker");
    env.step();
  }
  env.run_to(env.xings.back().t + kLatency + 1);
}

// Outputs read before step() are the ones sampled at the edge that step() clocks. A record is held
// from the cycle after its L1A, so the next record is held once its accept is among the decisions seen.
RateCount watch(Env& env, const std::string& name) {
  RateCount count;

  // open on a record boundary
  uint64_t limit = env.now() + 10 * kFillCrossings;
  for (;;) {
    const DutOut& out = env.dut().out();
    bool last = out.tvalid && out.tlast;
    env.step();
    if (last) break;
    if (env.now() >= limit) throw Failure(name + ": no record ended while the derandomizer was full");
  }

  uint64_t from = env.now(), to = from + 10 * kWatchCrossings;
  size_t first_decision = env.decisions.size();
  uint64_t done = env.records.size();
  uint64_t accepted = accepts_in(env);
  count.waiting = accepted - done;
  uint64_t held_before = env.vetoes_held, rule_before = env.vetoes_rule;
  bool in_record = false;
  uint64_t gap = 0, run = 0;
  uint64_t first_late = 0, first_late_gap = 0;

  // only a record held at the first beat of the one before is waiting, so the others are counted apart
  bool waited = count.waiting > 0;
  auto close_gap = [&](uint64_t next) {
    if (!waited) {
      ++count.unwaited;
      count.worst_start = std::max(count.worst_start, gap);
    } else {
      if (gap > 1 && !count.late++) {
        first_late = record_crossing(env, next);
        first_late_gap = gap;
      }
      count.worst_gap = std::max(count.worst_gap, gap);
    }
    gap = 0;
  };

  while (env.now() < to) {
    const DutOut& out = env.dut().out();
    if (out.tvalid) {
      if (!in_record) {
        close_gap(done);
        waited = accepted > done + 1;
      }
      in_record = !out.tlast;
      if (out.tlast) {
        ++done;
        ++count.records;
      }
      run = 0;
    } else if (accepted > done + (in_record ? 1 : 0)) {
      ++gap;
      if (waited) {
        ++count.idle;
        count.longest_run = std::max(count.longest_run, ++run);
      }
    } else {
      run = 0;
    }
    size_t before = env.decisions.size();
    env.step();
    for (size_t i = before; i < env.decisions.size(); ++i) accepted += env.decisions[i].accept;
  }
  if (waited) close_gap(done + (in_record ? 1 : 0));
  env.expect(done == env.records.size(), 0, name + ": records ended (harness count)", env.records.size(), done);

  // each record gets one record time to start and one to be sent, and at most six are held, so an
  // accept twelve record times before the close must have left
  for (size_t i = first_decision; i < env.decisions.size(); ++i) {
    const SeenDecision& d = env.decisions[i];
    ++count.decisions;
    count.accepts += d.accept;
    count.due += d.accept && d.cycle + 2 * eul::kMaxHeld * kRecordCycles < to;
  }
  count.vetoes_held = env.vetoes_held - held_before;
  count.vetoes_rule = env.vetoes_rule - rule_before;

  // one mismatch for the first late record, so that the counts below are printed
  env.expect(count.late == 0, first_late,
             name + ": cycles with m_axis_tvalid_o low since the previous first beat", 1, first_late_gap);
  std::printf("%s: %" PRIu64 " records in %" PRIu64 " crossings, %" PRIu64 " idle cycles, at most %" PRIu64
              " per record, %" PRIu64 " records with more than one, largest idle run %" PRIu64 ", %" PRIu64
              " accepts of %" PRIu64 " decisions, %" PRIu64 " vetoed with six held, %" PRIu64
              " by a rule, %" PRIu64 " waiting at the start, %" PRIu64 " accepts due by the end, %" PRIu64
              " records not waiting at the first beat of the one before, up to %" PRIu64 " idle cycles before theirs\n",
              name.c_str(), count.records, kWatchCrossings, count.idle, count.worst_gap, count.late,
              count.longest_run, count.accepts, count.decisions, count.vetoes_held, count.vetoes_rule,
              count.waiting, count.due, count.unwaited, count.worst_start);
  return count;
}

void expect_decided(Env& env, const RateCount& count, const std::string& name) {
  env.expect(count.decisions == kWatchCrossings, 0, name + ": decisions", kWatchCrossings, count.decisions);
  env.expect(count.accepts + count.vetoes_held + count.vetoes_rule >= count.decisions, 0,
             name + ": crossings neither accepted nor vetoed", 0,
             count.decisions - std::min(count.decisions, count.accepts + count.vetoes_held + count.vetoes_rule));
}

}  // namespace

void test_daq_rate(Env& env) {
  rate_start(env);

  // The window opens just after a last beat. The one idle cycle a record may take can then fall
  // before the first beat of the first record and inside the hundredth, which puts its last beat one
  // cycle after the window, so 99 records are the least allowed.
  auto expect_full_rate = [&](const RateCount& count, const std::string& name) {
    env.expect(count.records >= kWatchCrossings / 3 - 1, 0, name + ": records ended in 300 crossings",
               kWatchCrossings / 3, count.records);
  };

  // six held and no rule
  wait_full(env, "no rule");
  RateCount free_run = watch(env, "no rule");
  expect_full_rate(free_run, "no rule");
  env.expect(free_run.decisions == kWatchCrossings, 0, "no rule: decisions", kWatchCrossings, free_run.decisions);
  env.expect(free_run.accepts + free_run.vetoes_held == free_run.decisions, 0,
             "no rule: crossings neither accepted nor vetoed with six held", 0,
             free_run.decisions - std::min(free_run.decisions, free_run.accepts + free_run.vetoes_held));

  // The rule bank comes in at a marker while the derandomizer is full, because one accept in three
  // crossings would never fill it with the stream running at the rate under test.
  swap_rule(env, (1u << EUL_TCS_RULE_COUNT_SHIFT) | 3u, "rule 1 in 3");
  wait_full(env, "rule 1 in 3");
  RateCount rule_run = watch(env, "rule 1 in 3");
  expect_full_rate(rule_run, "rule 1 in 3");
  expect_decided(env, rule_run, "rule 1 in 3");
  env.expect(rule_run.vetoes_rule > 0, 0, "rule 1 in 3: accepts vetoed by rule 0", 1, 0);

  env.finish();
}

void test_daq_rule_rate(Env& env) {
  rate_start(env);

  for (uint32_t window = 4; window <= 7; ++window) {
    std::string name = "rule 1 in " + std::to_string(window);
    if (window > 4) swap_rule(env, 0, name + ", rules off");
    wait_full(env, name);

    // the derandomizer drains under these rules, so the rule comes in once it is full
    swap_rule(env, (1u << EUL_TCS_RULE_COUNT_SHIFT) | window, name);
    RateCount run = watch(env, name);
    expect_decided(env, run, name);
    env.expect(run.vetoes_rule > 0, 0, name + ": accepts vetoed by rule 0", 1, 0);
    env.expect(run.records >= run.waiting + run.due, 0, name + ": records waiting at the start or due by the end",
               run.waiting + run.due, run.records);
  }

  env.finish();
}

}  // namespace tb
