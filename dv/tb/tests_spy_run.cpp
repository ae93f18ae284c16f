#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

constexpr uint32_t kCtrl = 0x0300, kStatus = 0x0304, kStart = 0x0308, kCount = 0x030C, kRow = 0x031C;
constexpr uint32_t kArm = 1, kDisarm = 2;
constexpr int kRows = 128, kEntries = 12;
constexpr uint64_t kNever = ~0ull;
enum { idle = 0, armed = 1, running = 2, done = 3 };

uint32_t mode_addr(int w) { return 0x0310 + 4u * static_cast<uint32_t>(w); }
uint32_t word_addr(int lane) { return 0x9000 + 8u * static_cast<uint32_t>(lane); }
uint32_t side_addr(int lane) { return 0x9004 + 8u * static_cast<uint32_t>(lane); }
uint32_t part_addr(int entry, int j) {
  return 0x9400 + 16u * static_cast<uint32_t>(entry) + 4u * static_cast<uint32_t>(j);
}

struct State {
  int state = idle;
  bool orbit = false, missed = false;
  int taken = 0;
  uint32_t word() const {
    return static_cast<uint32_t>(state) | (orbit ? 4u : 0u) | (missed ? 8u : 0u) | (static_cast<uint32_t>(taken) << 8);
  }
};

// a crossing boundary as the harness saw it, with the words every lane delivered
struct Boundary {
  uint64_t n = 0, b = 0, index = 0;
  uint16_t xnum = 0;
  bool marker = false;
  std::array<bool, kLanes> parts{};
  std::array<Frame, kLanes> frame{};
};

struct Plan {
  uint64_t armed = kNever;   // completion of the ARM write
  uint16_t start = 0;
  int count = 12;
  uint64_t disarm = kNever;  // completion of the DISARM write
};

enum class Stop { none, armed_before_orbit, armed_in_orbit, in_run };

const char* stop_name(Stop s) {
  switch (s) {
    case Stop::none: return "run to its end";
    case Stop::armed_before_orbit: return "disarm before the orbit";
    case Stop::armed_in_orbit: return "disarm after the orbit began";
    default: return "disarm in the run";
  }
}

class Bench {
 public:
  Bench(Env& e, int length) : env(e), period(length) {
    env.on_word0 = [this](const Xing& x) { word0(x); };
  }

  Env& env;
  Gen& g = env.gen;
  int period;
  uint64_t first_marker = kNever;
  std::vector<Boundary> seen;
  Plan plan;
  State before;
  std::array<std::array<uint64_t, kLanes>, kRows> rows{};
  std::array<std::array<bool, kLanes>, kEntries> part{};
  std::array<int, 12> refusals{};
  int next_kind = 0;
  int mid_reads = 0;

  uint64_t here() const { return env.xings.empty() ? 0 : env.xings.back().index; }
  uint64_t boundary(uint64_t n) const { return env.grid(n) + 14; }
  bool marker_at(uint64_t n) const {
    return first_marker != kNever && n >= first_marker && (n - first_marker) % static_cast<uint64_t>(period) == 0;
  }

  // markers every period crossings, each scheduled two crossings ahead
  void orbits(uint64_t first) {
    first_marker = first;
    env.orbit_pulse(env.grid(first), 1);
  }

  void word0(const Xing& x) {
    if (marker_at(x.n + 2)) env.orbit_pulse(env.grid(x.n + 2), 1);
    Boundary s;
    s.n = x.n;
    s.b = x.t + 14;
    s.index = x.index;
    s.xnum = x.xnum;
    s.marker = x.marker;
    s.parts = x.parts;
    const Event* ev = env.event(x.n);
    for (int l = 0; l < kLanes; ++l) {
      Frame f = build_frame(ev ? ev->payload(l) : Payload{}, x.xnum);
      for (int k = 0; k < kFrameWords; ++k) s.frame[l][k] = f[k] & kWordMask;
    }
    seen.push_back(s);
  }

  // the state table of the specification, as an access set up in cycle setup sees it
  State predict(uint64_t setup, std::vector<size_t>* run = nullptr) const {
    if (plan.armed == kNever || setup <= plan.armed) return before;
    State s;
    s.state = armed;
    std::vector<size_t> taken;
    for (size_t i = 0; i < seen.size(); ++i) {
      const Boundary& x = seen[i];
      if (x.b <= plan.armed || x.b > setup) continue;
      bool busy = s.state == armed || s.state == running;
      if (plan.disarm != kNever && x.b >= plan.disarm + 2 && busy) {
        s.state = idle;
        break;
      }
      if (s.state == running) {
        if (static_cast<int>(taken.size()) < plan.count)
          taken.push_back(i);
        else
          s.state = done;
      } else if (s.state == armed) {
        if (!s.orbit) {
          if (x.marker && env.grid(x.n) >= plan.armed + 2) {
            s.orbit = true;
            if (x.xnum == plan.start) s.state = running, taken.push_back(i);
          }
        } else if (!s.missed) {
          if (x.marker)
            s.missed = true;
          else if (x.xnum == plan.start)
            s.state = running, taken.push_back(i);
        }
      }
    }
    s.taken = static_cast<int>(taken.size());
    if (run) *run = taken;
    return s;
  }

  bool busy(uint64_t setup) const {
    int s = predict(setup).state;
    return s == armed || s == running;
  }

  // SPY_STATUS read with its setup now: state, ORBIT, MISSED and the taken count exactly
  State status(const std::string& when) {
    ApbResult r = env.read(kStatus);
    env.expect(!r.err, here(), "SPY_STATUS " + when + " pslverr_o", 0, 1);
    env.expect((r.rdata & ~0xF1Fu) == 0, here(), "SPY_STATUS reserved bits " + when, 0, r.rdata & ~0xF1Fu);
    env.expect(!(r.rdata & 0x10u), here(), "SPY_STATUS buffer clearing " + when, 0, 1);
    State want = predict(r.setup);
    env.expect((r.rdata & 0xF0Fu) == want.word(), here(),
               "SPY_STATUS " + when + " set up in cycle " + std::to_string(r.setup), want.word(), r.rdata & 0xF0Fu);
    eul::SpyStatus m = env.model.spy_status_at(r.setup);
    env.expect(static_cast<int>(m.state) == want.state && m.taken == want.taken, here(),
               "model spy state and crossings taken " + when, want.word() & 0xF03u,
               static_cast<uint32_t>(m.state) | (static_cast<uint32_t>(m.taken) << 8));
    State got;
    got.state = static_cast<int>(r.rdata & 3u);
    got.orbit = r.rdata & 4u;
    got.missed = r.rdata & 8u;
    got.taken = static_cast<int>((r.rdata >> 8) & 15u);
    return got;
  }

  // one control write or window access of a random kind, which the state must refuse
  void refused(const std::string& when) {
    int kind = next_kind++ % static_cast<int>(refusals.size());
    int lane = static_cast<int>(g.uniform(0, kLanes - 1));
    int entry = static_cast<int>(g.uniform(0, kEntries - 1)), j = static_cast<int>(g.uniform(0, 3));
    uint32_t data = g.uniform(0, 0xFFFFFFFFu);
    ApbResult r;
    switch (kind) {
      case 0: r = env.write(kStart, (plan.start + 1 + g.uniform(0, 100)) & 0xFFFu); break;
      case 1: r = env.write(kCount, plan.count % 12 + 1); break;
      case 2: r = env.write(mode_addr(j % 3), 0xFFFFFFFFu); break;
      case 3: r = env.write(kRow, data & 0x7Fu); break;
      case 4: r = env.write(kCtrl, kArm); break;
      // both bits set is refused in every state, so it must not disarm
      case 5: r = env.write(kCtrl, kArm | kDisarm); break;
      case 6: r = env.read(word_addr(lane)); break;
      case 7: r = env.read(side_addr(lane)); break;
      case 8: r = env.read(part_addr(entry, j)); break;
      case 9: r = env.write(word_addr(lane), data); break;
      case 10: r = env.write(side_addr(lane), data); break;
      default: r = env.write(part_addr(entry, j), data); break;
    }
    bool want = kind == 5 || busy(r.setup);
    env.expect(r.err == want, here(), "access of kind " + std::to_string(kind) + " " + when + " pslverr_o", want, r.err);
    if (r.err && busy(r.setup)) ++refusals[kind];
  }

  void write_ok(uint32_t addr, uint32_t data, const std::string& what) {
    ApbResult r = env.write(addr, data);
    env.expect(!r.err, here(), what + " pslverr_o", 0, 1);
  }

  // rows 0, 9 and one between of a crossing slot (past 119 the last eight rows), and its status
  // entry, hold random words so that a stray write shows
  std::vector<int> slot_rows(int slot) {
    int first = std::min(10 * slot, kRows - 8), last = std::min(10 * slot + 9, kRows - 1);
    return {first, static_cast<int>(g.uniform(static_cast<unsigned>(first + 1), static_cast<unsigned>(last - 1))), last};
  }

  void fill_slot(int slot, const std::vector<int>& slot_rows) {
    for (int row : slot_rows) {
      write_ok(kRow, static_cast<uint32_t>(row), "SPY_ROW");
      for (int l = 0; l < kLanes; ++l) {
        uint64_t w = (static_cast<uint64_t>(g.uniform(0, 7)) << 32) | g.uniform(0, 0xFFFFFFFFu);
        write_ok(word_addr(l), static_cast<uint32_t>(w), "SPY_WORD write");
        write_ok(side_addr(l), static_cast<uint32_t>(w >> 32), "SPY_SIDE write");
        rows[row][l] = w;
      }
    }
    if (slot >= kEntries) return;
    for (int j = 0; j < 3; ++j) {
      uint32_t v = g.uniform(0, 0xFFFFFFFFu);
      write_ok(part_addr(slot, j), v, "SPY_PART write");
      for (int b = 0; b < 32 && 32 * j + b < kLanes; ++b) part[slot][32 * j + b] = (v >> b) & 1u;
    }
  }

  void check_row(int row, const std::string& when) {
    write_ok(kRow, static_cast<uint32_t>(row), "SPY_ROW");
    int wrong = 0;
    for (int l = 0; l < kLanes; ++l) {
      ApbResult a = env.read(word_addr(l));
      ApbResult b = env.read(side_addr(l));
      env.expect(!a.err && !b.err, here(), "window read " + when + " pslverr_o", 0, 1);
      uint64_t got = (static_cast<uint64_t>(b.rdata & 7u) << 32) | a.rdata;
      std::string where = "row " + std::to_string(row) + " lane " + std::to_string(l) + " " + when;
      if (got != rows[row][l] && wrong++ < 4) env.error(row, "spy " + where, rows[row][l], got);
      env.expect((b.rdata & ~7u) == 0, here(), "SPY_SIDE reserved bits, " + where, 0, b.rdata);
      if (env.model.spy_word(row, l) != rows[row][l] && wrong++ < 4)
        env.error(row, "model spy " + where, rows[row][l], env.model.spy_word(row, l));
    }
  }

  void check_parts(const std::string& when) {
    for (int i = 0; i < kEntries; ++i) {
      for (int j = 0; j < 4; ++j) {
        uint32_t want = 0;
        for (int b = 0; b < 32 && j < 3; ++b)
          if (32 * j + b < kLanes && part[i][32 * j + b]) want |= 1u << b;
        ApbResult r = env.read(part_addr(i, j));
        env.expect(!r.err && r.rdata == want, i, "SPY_PART entry " + std::to_string(i) + " word " + std::to_string(j) +
                   " " + when, want, r.err ? 0xDEAD0000u : r.rdata);
      }
      for (int l = 0; l < kLanes; ++l)
        if (env.model.spy_part(i)[l] != part[i][l]) {
          env.error(i, "model SPY_PART entry " + std::to_string(i) + " lane " + std::to_string(l) + " " + when,
                    part[i][l], env.model.spy_part(i)[l]);
          break;
        }
    }
  }

  // the crossings a finished plan took, into the image
  void settle(int want_taken, const std::string& when) {
    std::vector<size_t> run;
    State s = predict(env.now(), &run);
    env.expect(s.taken == want_taken, here(), "crossings taken by the harness's state table, " + when, want_taken,
               s.taken);
    const auto& model_run = env.model.spy_run();
    env.expect(model_run.size() == run.size(), here(), "model run length, " + when, run.size(), model_run.size());
    for (size_t i = 0; i < std::min(run.size(), model_run.size()); ++i)
      env.expect(model_run[i] == seen[run[i]].index, i, "model run crossing, " + when, seen[run[i]].index,
                 model_run[i]);
    for (size_t i = 0; i < run.size(); ++i) {
      const Boundary& x = seen[run[i]];
      for (int l = 0; l < kLanes; ++l) {
        for (int k = 0; k < kFrameWords; ++k) rows[10 * i + k][l] = x.frame[l][k];
        part[i][l] = x.parts[l];
      }
    }
  }

  // first crossing from the one given at which a marker is applied
  uint64_t next_marker(uint64_t n) const {
    while (!marker_at(n)) ++n;
    return n;
  }
};

}  // namespace

// spy_run: the crossings taken while a run goes on, disarms at every phase while armed and running,
// and every access the state must refuse
void test_spy_run(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const int period = static_cast<int>(g.uniform(24, 32));
  Bench bench(env, period);
  bench.next_kind = static_cast<int>(g.uniform(0, 11));
  env.generator = [&env](Event& ev, uint64_t) { traffic(env, ev); };
  env.start([&] {
    standard_thresholds(env);
    env.menu_accept_all();
  });
  bench.orbits(env.grid_index(env.next_grid(env.now() + 1)) + 1);
  env.run_crossings(static_cast<uint64_t>(period) + 2);
  auto here = [&] { return bench.here(); };

  struct Case {
    Stop stop;
    int count;
    bool end_read;   // a window access in the first cycle of idle or done, else one in the cycle before
  };
  std::vector<Case> cases = {{Stop::none, static_cast<int>(g.uniform(1, 12)), true},
                             {Stop::armed_before_orbit, static_cast<int>(g.uniform(1, 12)), true},
                             {Stop::armed_in_orbit, static_cast<int>(g.uniform(1, 12)), true},
                             {Stop::in_run, static_cast<int>(g.uniform(1, 12)), true},
                             {Stop::in_run, static_cast<int>(g.uniform(1, 12)), true},
                             {Stop::none, static_cast<int>(g.uniform(1, 12)), false}};
  std::array<int, 12> phases_used{};

  for (size_t pass = 0; pass < cases.size(); ++pass) {
    const Case& c = cases[pass];
    std::string name = std::string(stop_name(c.stop)) + ", pass " + std::to_string(pass);
    State s = bench.status("before " + name);
    env.expect(s.state == idle || s.state == done, here(), "idle or done before " + name, idle, s.state);

    // the plan: start number, and where the disarm completes
    uint16_t start = static_cast<uint16_t>(g.uniform(c.stop == Stop::armed_in_orbit ? 3 : 0, period - 1));
    int k = c.stop == Stop::in_run ? static_cast<int>(g.uniform(0, static_cast<unsigned>(c.count - 1))) : 0;
    // the first disarm in a run completes three to nine cycles before its boundary, the second
    // two cycles or less, which moves it to the next boundary below two
    int phase = static_cast<int>(pass == 4 ? g.uniform(0, 2) : g.uniform(3, 9));
    int taken = c.stop == Stop::none ? c.count : c.stop == Stop::in_run ? (phase < 2 ? k + 1 : k) : 0;
    // refused window writes go to the row shown, taken or one of the rows filled below
    std::vector<int> untouched = bench.slot_rows(taken);
    int spy_row = g.chance(0.5) && taken > 0 ? static_cast<int>(g.uniform(0, static_cast<unsigned>(10 * taken - 1)))
                                              : untouched[g.uniform(0, 2)];
    env.note(name + ": start " + std::to_string(start) + ", count " + std::to_string(c.count) + ", stop at run crossing " +
             std::to_string(k) + " phase " + std::to_string(phase));

    bench.fill_slot(taken, untouched);
    bench.write_ok(kStart, start, "SPY_START");
    bench.write_ok(kCount, static_cast<uint32_t>(c.count), "SPY_COUNT");
    for (int w = 0; w < 3; ++w) bench.write_ok(mode_addr(w), 0, "SPY_MODE");
    bench.write_ok(kRow, static_cast<uint32_t>(spy_row), "SPY_ROW");
    // a disarm before the orbit needs the orbit's marker a whole period away
    if (c.stop == Stop::armed_before_orbit)
      env.run_to(env.grid(bench.next_marker(env.grid_index(env.now()) + 1)) + 3);
    env.run(g.uniform(0, 9));

    bench.before = bench.predict(env.now());
    Plan p;
    p.start = start;
    p.count = c.count;
    ApbResult arm = env.write(kCtrl, kArm);
    env.expect(!arm.err, here(), "ARM " + name + " pslverr_o", 0, 1);
    p.armed = arm.done;
    bench.plan = p;

    uint64_t orbit_n = bench.next_marker(env.grid_index(env.next_grid(p.armed + 2)));
    uint64_t first_n = orbit_n + start;
    auto run_b = [&](int i) { return bench.boundary(first_n + static_cast<uint64_t>(i)); };

    // where the disarm completes and the boundary at which the state leaves armed or running
    uint64_t disarm_at = kNever, end = run_b(c.count);
    if (c.stop == Stop::armed_before_orbit) {
      disarm_at = env.now() + 20 + g.uniform(0, static_cast<unsigned>(bench.boundary(orbit_n) - 2 - env.now() - 20));
    } else if (c.stop == Stop::armed_in_orbit) {
      disarm_at = bench.boundary(orbit_n) + 1 + g.uniform(0, static_cast<unsigned>(run_b(0) - 3 - bench.boundary(orbit_n)));
    } else if (c.stop == Stop::in_run) {
      disarm_at = run_b(k) - static_cast<uint64_t>(phase);
      ++phases_used[phase];
    }
    if (disarm_at != kNever) {
      end = bench.boundary(env.grid_index(disarm_at + 2 + 9 - 14));
      while (end < disarm_at + 2) end += 10;
    }

    // reads and refused accesses up to the disarm and the end, none of them in the way of either
    auto room = [&](uint64_t need) {
      uint64_t next = disarm_at != kNever && env.now() < disarm_at ? disarm_at - 1 : end - 2;
      return env.now() + need <= next;
    };
    bool disarmed = false;
    int mid_missing = 0;
    auto disarm_due = [&] {
      if (disarmed || disarm_at == kNever) return;
      env.run_to(disarm_at - 1);
      ApbResult r = env.write(kCtrl, kDisarm);
      env.expect(!r.err && r.done == disarm_at, here(), "DISARM " + name + " completion", disarm_at, r.err ? 0 : r.done);
      bench.plan.disarm = r.done;
      disarmed = true;
    };

    if (room(12)) bench.status("armed, " + name);
    if (room(12)) bench.refused("armed, " + name);
    // more of them while the buffer waits for its orbit and its start
    uint64_t wait_end = std::min(bench.boundary(orbit_n), end) - 14;
    for (int r = 0; r < 12; ++r) {
      uint64_t next = env.now() + g.uniform(5, 40);
      if (next + 12 > wait_end || (disarm_at != kNever && next + 13 > disarm_at)) break;
      env.run_to(next);
      bench.refused("armed, " + name);
    }
    // a SPY_STATUS read set up at the cycle given, or the first free one after it up to latest
    auto read_at = [&](uint64_t target, uint64_t latest, const std::string& when) {
      if (!disarmed && disarm_at != kNever && std::max(target, env.now()) + 3 > disarm_at) disarm_due();
      uint64_t setup = std::max(target, env.now());
      if (setup > latest || setup + 4 > end) return false;
      env.run_to(setup);
      bench.status(when);
      return true;
    };
    for (int i = -1; i < c.count; ++i) {
      uint64_t b = i < 0 ? bench.boundary(orbit_n) : run_b(i);
      if (b >= end) break;
      std::string when = "at boundary " + std::to_string(b) + ", " + name;
      // the boundary or the cycle before it, then one cycle of the crossing, before a disarm due in it
      uint64_t edge = g.chance(0.5) ? b - 1 : b;
      read_at(edge, edge, (edge < b ? "in the cycle before, " : "in the boundary cycle, ") + when);
      uint64_t latest = std::min(b + 9, end - 4);
      uint64_t target = b + g.uniform(1, 9);
      if (!disarmed && disarm_at != kNever && disarm_at >= b + 3 && disarm_at <= b + 12)
        target = std::min(target, disarm_at - 3);
      bool mid = read_at(std::min(target, latest), latest, "inside the crossing, " + when);
      if (i >= 0) ++(mid ? bench.mid_reads : mid_missing);
      for (int r = 0; r < 2; ++r)
        if (room(12) && env.now() + 12 <= b + 14) bench.refused("in the run, " + name);
    }
    disarm_due();

    // the last cycle busy, then the first idle or done cycle
    if (c.end_read) {
      // a disarm completing two cycles before its boundary leaves no room for the read
      if (env.now() <= end - 2) {
        env.run_to(end - 2);
        State last = bench.status("two cycles before the end, " + name);
        env.expect(last.state == armed || last.state == running, here(), "busy two cycles before the end, " + name,
                   running, last.state);
      }
      env.run_to(end);
      int lane = static_cast<int>(g.uniform(0, kLanes - 1));
      ApbResult r = env.read(g.chance(0.5) ? word_addr(lane) : part_addr(static_cast<int>(g.uniform(0, 11)), 0));
      env.expect(r.setup == end, here(), "window access setup at the end, " + name, end, r.setup);
      env.expect(!r.err, here(), "window access in the first cycle after the end, " + name + " pslverr_o", 0, 1);
    } else {
      env.run_to(end - 1);
      int lane = static_cast<int>(g.uniform(0, kLanes - 1));
      ApbResult r = env.write(word_addr(lane), g.uniform(0, 0xFFFFFFFFu));
      env.expect(r.setup == end - 1, here(), "window write setup before the end, " + name, end - 1, r.setup);
      env.expect(r.err, here(), "window write in the last busy cycle, " + name + " pslverr_o", 1, 0);
    }
    env.expect(mid_missing == 0, here(), "crossings taken without a SPY_STATUS read inside them, " + name, 0,
               mid_missing);
    s = bench.status("after the end, " + name);
    int want_state = c.stop == Stop::none ? done : idle;
    State want{want_state, c.stop != Stop::armed_before_orbit, false, taken};
    env.expect(s.word() == want.word(), here(), "state after the end, " + name, want.word(), s.word());

    // nothing refused changed a register
    State after = bench.predict(env.now());
    env.expect(after.word() == want.word(), here(), "harness state table after the end, " + name, want.word(),
               after.word());
    uint32_t v = env.read(kStart).rdata;
    env.expect(v == start, here(), "SPY_START after " + name, start, v);
    v = env.read(kCount).rdata;
    env.expect(v == static_cast<uint32_t>(c.count), here(), "SPY_COUNT after " + name, c.count, v);
    for (int w = 0; w < 3; ++w) {
      v = env.read(mode_addr(w)).rdata;
      env.expect(v == 0, here(), "SPY_MODE" + std::to_string(w) + " after " + name, 0, v);
    }
    v = env.read(kRow).rdata;
    env.expect(v == static_cast<uint32_t>(spy_row), here(), "SPY_ROW after " + name, spy_row, v);

    // the crossings taken are whole, and the slot after them is as it was
    bench.settle(taken, name);
    std::vector<int> check = {spy_row};
    if (taken > 0)
      for (int row = 10 * (taken - 1); row < 10 * taken; ++row) check.push_back(row);
    check.insert(check.end(), untouched.begin(), untouched.end());
    std::sort(check.begin(), check.end());
    check.erase(std::unique(check.begin(), check.end()), check.end());
    for (int row : check) bench.check_row(row, "after " + name);
    bench.check_parts("after " + name);
    env.run_crossings(g.uniform(1, 5));
  }

  std::printf("SPY_STATUS reads inside run crossings %d, refused accesses", bench.mid_reads);
  for (int n : bench.refusals) std::printf(" %d", n);
  std::printf(", disarm phases");
  for (int n : phases_used) std::printf(" %d", n);
  std::printf("\n");

  // every kind of refused access was tried while the buffer was busy
  for (size_t kind = 0; kind < bench.refusals.size(); ++kind)
    env.expect(bench.refusals[kind] > 0, 0, "refusals while busy of access kind " + std::to_string(kind), 1, 0);
  env.finish();
}

}  // namespace tb
