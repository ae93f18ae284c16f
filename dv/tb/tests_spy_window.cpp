#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <string>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

// bounds of a window access from its setup phase to pready_o (interface specification, Spy buffer
// window): 140 cycles while the clear after reset may run, 8 once it is done
constexpr uint64_t kWindowCycles = 8;
constexpr uint64_t kClearAccessCycles = 140;

constexpr uint32_t kCtrl = 0x0300, kStatus = 0x0304, kStart = 0x0308, kCount = 0x030C, kRow = 0x031C;
constexpr uint32_t kArm = 1, kDisarm = 2;
constexpr uint32_t kClearing = 1u << 4;
constexpr int kRows = 128, kEntries = 12;
constexpr int kPeriod = 16;
constexpr int kResetCycles = 4;
constexpr uint64_t kNever = ~0ull;
enum { idle = 0, armed = 1, running = 2, done = 3 };

uint32_t mode_addr(int w) { return 0x0310 + 4u * static_cast<uint32_t>(w); }
uint32_t word_addr(int lane) { return 0x9000 + 8u * static_cast<uint32_t>(lane); }
uint32_t side_addr(int lane) { return word_addr(lane) + 4u; }
uint32_t part_addr(int entry, int j) {
  return 0x9400 + 16u * static_cast<uint32_t>(entry) + 4u * static_cast<uint32_t>(j);
}
bool in_window(uint32_t addr) {
  addr &= 0xFFFCu;
  return addr >= 0x9000 && addr < 0xA000;
}
bool lane_cell(uint32_t addr) {
  addr &= 0xFFFCu;
  return addr >= 0x9000 && addr < word_addr(kLanes);
}
bool part_cell(uint32_t addr) {
  addr &= 0xFFFCu;
  return addr >= 0x9400 && addr < part_addr(kEntries, 0);
}

enum Kind { word_read, word_write, side_read, side_write, part_read, part_write, refused, kinds };
const char* const kind_names[kinds] = {"SPY_WORD read", "SPY_WORD write", "SPY_SIDE read", "SPY_SIDE write",
                                       "SPY_PART read", "SPY_PART write", "refused"};

// pairs of back-to-back accesses on one row or status entry, the second after a write
enum Pair { raw_word, waw_word, raw_half, waw_half, raw_lane, waw_lane, raw_part, waw_part, row_then_window, pairs };
const char* const pair_names[pairs] = {"same word read", "same word write", "other half read", "other half write",
                                       "next lane read", "next lane write", "status read", "status write",
                                       "SPY_ROW then window"};

struct Cycles {
  uint64_t count = 0, min = kNever, max = 0;
  void add(uint64_t w) {
    ++count;
    min = std::min(min, w);
    max = std::max(max, w);
  }
};

class Bench {
 public:
  explicit Bench(Env& e) : env(e) {
    env.on_word0 = [this](const Xing& x) {
      if (marker_at(x.n + 2)) env.orbit_pulse(env.grid(x.n + 2), 1);
    };
  }

  Env& env;
  Gen& g = env.gen;
  uint64_t first_marker = kNever;
  uint64_t clear_done = kNever;   // first setup cycle known to see the clear after reset done
  std::array<Cycles, kinds> cycles;
  Cycles clearing;
  std::array<int, pairs> pair_count{};
  int reads_checked = 0, burst_accesses = 0;
  int filled_lane = 0;   // a lane of row 0 written before the latest reset

  uint64_t here() const { return env.xings.empty() ? 0 : env.xings.back().index; }

  // markers every kPeriod crossings, each scheduled two crossings ahead
  void orbits(uint64_t first) {
    first_marker = first;
    env.orbit_pulse(env.grid(first), 1);
  }
  bool marker_at(uint64_t n) const {
    return first_marker != kNever && n >= first_marker && (n - first_marker) % kPeriod == 0;
  }

  // back-to-back accesses: each set up in the cycle after the previous one completed
  void begin(uint64_t previous_done = kNever) {
    burst = true;
    last_done = previous_done;
    last = Last();
  }
  void end() {
    burst = false;
    last = Last();
  }

  uint32_t model_value(uint32_t addr) const {
    addr &= 0xFFFCu;
    if (lane_cell(addr)) {
      uint64_t cell = env.model.spy_word(env.model.spy_row(), static_cast<int>((addr - 0x9000) / 8));
      return addr % 8 ? static_cast<uint32_t>(cell >> 32) & 7u : static_cast<uint32_t>(cell);
    }
    if (!part_cell(addr)) return 0;
    int entry = static_cast<int>((addr - 0x9400) / 16), j = static_cast<int>((addr - 0x9400) % 16 / 4);
    uint32_t v = 0;
    for (int b = 0; b < 32 && j < 3 && 32 * j + b < kLanes; ++b)
      if (env.model.spy_part(entry)[32 * j + b]) v |= 1u << b;
    return v;
  }

  ApbResult go(bool write, uint32_t addr, uint32_t data, const std::string& what, uint8_t strb = 0xF) {
    int row = env.model.spy_row();
    ApbResult r = env.access(write, addr, data, write ? strb : 0);
    std::string at = what + " set up in cycle " + std::to_string(r.setup);
    if (burst) {
      ++burst_accesses;
      if (last_done != kNever)
        env.expect(r.setup == last_done + 1, here(), at + ", setup after the previous access", last_done + 1, r.setup);
    }
    last_done = r.done;

    if (in_window(addr)) {
      uint64_t wait = r.done - r.setup;
      bool cleared = r.setup >= clear_done;
      uint64_t bound = cleared ? kWindowCycles : kClearAccessCycles;
      env.expect(wait <= bound, here(), at + ", cycles from setup to pready_o", bound, wait);
      if (!cleared)
        clearing.add(wait);
      else
        cycles[r.err ? refused : kind_of(write, addr)].add(wait);
      if (!write && !r.err) {
        uint32_t want = model_value(addr);
        env.expect(r.rdata == want, here(), at + ", read data against the model", want, r.rdata);
        ++reads_checked;
      }
    }
    if ((addr & 0xFFFCu) == kStatus && !write && !r.err) {
      bool busy_clearing = r.rdata & kClearing;
      if (!busy_clearing) clear_done = std::min(clear_done, r.setup);
      else
        env.expect(r.setup < clear_done, here(), at + ", SPY_STATUS clearing after it was seen done", 0, 1);
    }
    classify(write, addr, row, r.err);
    return r;
  }

  ApbResult wr(uint32_t addr, uint32_t data, const std::string& what) { return go(true, addr, data, what); }
  ApbResult rd(uint32_t addr, const std::string& what) { return go(false, addr, 0, what); }

  // the buffer must be idle or done here, so every window access is accepted
  void accepted(const ApbResult& r, const std::string& what) {
    env.expect(!r.err, here(), what + " pslverr_o", 0, 1);
  }

  // patterns of back-to-back accesses, each read compared with the model

  void same_word(int lane, const std::string& when) {
    std::string n = "same word, " + when;
    accepted(wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n), n);
    rd(word_addr(lane), n);
    wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    rd(word_addr(lane), n);
    rd(word_addr(lane), n);
    wr(side_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    wr(side_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    rd(side_addr(lane), n);
  }

  void next_lanes(int lane, const std::string& when) {
    int other = lane == kLanes - 1 ? lane - 1 : lane + 1;
    std::string n = "neighbouring lanes, " + when;
    accepted(wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n), n);
    wr(word_addr(other), g.uniform(0, 0xFFFFFFFFu), n);
    rd(word_addr(lane), n);
    rd(word_addr(other), n);
    wr(side_addr(other), g.uniform(0, 0xFFFFFFFFu), n);
    rd(side_addr(lane), n);
    wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    rd(word_addr(other), n);
    rd(side_addr(other), n);
    rd(word_addr(lane), n);
  }

  void halves(int lane, const std::string& when) {
    std::string n = "payload and side of one lane, " + when;
    accepted(wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n), n);
    wr(side_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    rd(word_addr(lane), n);
    rd(side_addr(lane), n);
    wr(side_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    rd(word_addr(lane), n);
    wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    rd(side_addr(lane), n);
    rd(word_addr(lane), n);
  }

  void status_words(int entry, int j, const std::string& when) {
    int other_j = j == 2 ? 1 : j + 1;
    int other_entry = entry == kEntries - 1 ? entry - 1 : entry + 1;
    std::string n = "status words, " + when;
    accepted(wr(part_addr(entry, j), g.uniform(0, 0xFFFFFFFFu), n), n);
    wr(part_addr(entry, other_j), g.uniform(0, 0xFFFFFFFFu), n);
    rd(part_addr(entry, j), n);
    rd(part_addr(entry, other_j), n);
    wr(part_addr(entry, j), g.uniform(0, 0xFFFFFFFFu), n);
    rd(part_addr(entry, j), n);
    wr(part_addr(other_entry, j), g.uniform(0, 0xFFFFFFFFu), n);
    wr(part_addr(entry, j), g.uniform(0, 0xFFFFFFFFu), n);
    rd(part_addr(other_entry, j), n);
    rd(part_addr(entry, j), n);
    wr(part_addr(entry, 3), 0xFFFFFFFFu, n);
    rd(part_addr(entry, 3), n);
    rd(part_addr(entry, 2), n);
  }

  void rows(int lane, const std::string& when) {
    int a = static_cast<int>(g.uniform(0, kRows - 1)), b = static_cast<int>(g.uniform(0, kRows - 1));
    if (b == a) b = (a + 1) % kRows;
    std::string n = "SPY_ROW changed between, " + when;
    wr(kRow, static_cast<uint32_t>(a), n);
    accepted(wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n), n);
    wr(kRow, static_cast<uint32_t>(b), n);
    rd(word_addr(lane), n);
    wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n);
    wr(kRow, static_cast<uint32_t>(a), n);
    rd(word_addr(lane), n);
    rd(side_addr(lane), n);
    wr(kRow, static_cast<uint32_t>(b), n);
    rd(word_addr(lane), n);
  }

  void mixed(int lane, int entry, int j, const std::string& when) {
    std::string n = "window and status words, " + when;
    accepted(wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n), n);
    rd(part_addr(entry, j), n);
    wr(part_addr(entry, j), g.uniform(0, 0xFFFFFFFFu), n);
    rd(word_addr(lane), n);
    rd(part_addr(entry, j), n);
    rd(kStatus, n);
    rd(side_addr(lane), n);
  }

  // refused writes between accepted ones leave the cells as they were
  void refusals(int lane, int entry, int j, const std::string& when) {
    std::string n = "refused writes between, " + when;
    accepted(wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n), n);
    ApbResult r = go(true, word_addr(lane), g.uniform(0, 0xFFFFFFFFu), n, static_cast<uint8_t>(g.uniform(1, 14)));
    env.expect(r.err, here(), n + ", write with partial strobes pslverr_o", 1, 0);
    rd(word_addr(lane), n);
    r = go(true, part_addr(entry, j), g.uniform(0, 0xFFFFFFFFu), n, static_cast<uint8_t>(g.uniform(1, 14)));
    env.expect(r.err, here(), n + ", status write with partial strobes pslverr_o", 1, 0);
    rd(part_addr(entry, j), n);
    r = wr(word_addr(kLanes + static_cast<int>(g.uniform(0, 51))), g.uniform(0, 0xFFFFFFFFu), n);
    env.expect(r.err, here(), n + ", write past lane 75 pslverr_o", 1, 0);
    rd(word_addr(lane), n);
  }

  void pattern(int which, const std::string& when) {
    int lane = static_cast<int>(g.uniform(0, kLanes - 1));
    int entry = static_cast<int>(g.uniform(0, kEntries - 1)), j = static_cast<int>(g.uniform(0, 2));
    switch (which % 7) {
      case 0: same_word(lane, when); break;
      case 1: next_lanes(lane, when); break;
      case 2: halves(lane, when); break;
      case 3: status_words(entry, j, when); break;
      case 4: rows(lane, when); break;
      case 5: mixed(lane, entry, j, when); break;
      default: refusals(lane, entry, j, when); break;
    }
  }

  // a random run of accesses over three neighbouring lanes, two rows and two status entries
  void random_burst(int length, const std::string& when) {
    int base = static_cast<int>(g.uniform(0, kLanes - 3));
    int row_a = static_cast<int>(g.uniform(0, kRows - 1)), row_b = static_cast<int>(g.uniform(0, kRows - 1));
    int entry = static_cast<int>(g.uniform(0, kEntries - 2));
    std::string n = "random sequence, " + when;
    begin();
    for (int a = 0; a < length; ++a) {
      if (g.chance(0.1)) {
        end();
        env.run(g.uniform(1, 3));
        begin();
      }
      int lane = base + static_cast<int>(g.uniform(0, 2));
      int e = entry + static_cast<int>(g.uniform(0, 1)), j = static_cast<int>(g.uniform(0, 3));
      uint32_t data = g.uniform(0, 0xFFFFFFFFu);
      unsigned pick = g.uniform(0, 99);
      if (pick < 14) wr(word_addr(lane), data, n);
      else if (pick < 33) rd(word_addr(lane), n);
      else if (pick < 43) wr(side_addr(lane), data, n);
      else if (pick < 53) rd(side_addr(lane), n);
      else if (pick < 63) wr(part_addr(e, j), data, n);
      else if (pick < 75) rd(part_addr(e, j), n);
      else if (pick < 85) wr(kRow, static_cast<uint32_t>(g.chance(0.5) ? row_a : row_b), n);
      else if (pick < 90) rd(kStatus, n);
      else if (pick < 95) go(true, g.chance(0.5) ? word_addr(lane) : part_addr(e, j), data, n,
                             static_cast<uint8_t>(g.uniform(1, 14)));
      else {
        uint32_t unmapped = g.chance(0.5) ? part_addr(kEntries + static_cast<int>(g.uniform(0, 3)), j)
                                          : 0x9800u + 4u * g.uniform(0, 255);
        go(g.chance(0.5), unmapped, data, n);
      }
    }
    end();
  }

  // known words in row 0 and elsewhere, for the clear to remove
  void fill() {
    begin();
    for (int row : {0, static_cast<int>(g.uniform(1, kRows - 1))}) {
      wr(kRow, static_cast<uint32_t>(row), "fill before reset");
      for (int k = 0; k < 4; ++k) {
        int lane = static_cast<int>(g.uniform(0, kLanes - 1));
        if (row == 0) filled_lane = lane;
        wr(word_addr(lane), g.uniform(1, 0xFFFFFFFFu), "fill before reset");
        wr(side_addr(lane), g.uniform(1, 7), "fill before reset");
      }
    }
    for (int k = 0; k < 3; ++k)
      wr(part_addr(static_cast<int>(g.uniform(0, kEntries - 1)), k), g.uniform(1, 0xFFFFFFFFu), "fill before reset");
    end();
  }

  int state_at(uint64_t cycle) const { return static_cast<int>(env.model.spy_status_at(cycle).state); }

  // step until the model has taken the given number of crossings of a run
  bool wait_taken(int taken, uint64_t limit_cycles) {
    uint64_t limit = env.now() + limit_cycles;
    while (env.now() < limit) {
      eul::SpyStatus s = env.model.spy_status();
      if (static_cast<int>(s.state) == running && s.taken == taken) return true;
      env.step();
    }
    return false;
  }

  void arm(uint16_t start, int count, int row, const std::string& what) {
    begin();
    wr(kStart, start, what);
    wr(kCount, static_cast<uint32_t>(count), what);
    for (int w = 0; w < 3; ++w) wr(mode_addr(w), 0, what);
    wr(kRow, static_cast<uint32_t>(row), what);
    ApbResult r = wr(kCtrl, kArm, what);
    env.expect(!r.err, here(), what + ", ARM pslverr_o", 0, 1);
    end();
  }

  // window accesses from the first cycle b of a state that accepts them; with refused_before, the burst
  // starts with a window read set up two cycles before b, which the old state refuses
  void from_boundary(uint64_t b, int want_state, int want_before, bool refused_before, int row,
                     const std::string& when) {
    int lane = static_cast<int>(g.uniform(0, kLanes - 1));
    if (refused_before) {
      env.run_to(b - 2);
      begin();
      ApbResult r = rd(side_addr(lane), "two cycles before " + when);
      env.expect(r.err, here(), "window read two cycles before " + when + " pslverr_o", 1, 0);
    } else {
      env.run_to(b);
      begin(b - 1);
    }
    ApbResult r = rd(word_addr(lane), "row " + std::to_string(row) + " " + when);
    env.expect(!r.err, here(), "window read " + when + " pslverr_o", 0, 1);
    if (!refused_before) env.expect(r.setup == b, here(), "window read setup, " + when, b, r.setup);
    env.expect(state_at(b) == want_state && state_at(b - 1) == want_before, here(),
               "model state in the cycle before and the first cycle, " + when, (want_before << 4) | want_state,
               (state_at(b - 1) << 4) | state_at(b));
    rd(side_addr(lane), when);
    wr(word_addr(lane), g.uniform(0, 0xFFFFFFFFu), when);
    rd(word_addr(lane), when);
    pattern(static_cast<int>(g.uniform(0, 6)), when);
    pattern(static_cast<int>(g.uniform(0, 6)), when);
    end();
  }

  void summary() const {
    std::printf("spy window cycles from setup to pready_o after the clear:");
    for (int k = 0; k < kinds; ++k)
      std::printf(" %s %" PRIu64 "-%" PRIu64 " (%" PRIu64 ")", kind_names[k], cycles[k].count ? cycles[k].min : 0,
                  cycles[k].max, cycles[k].count);
    std::printf("; during the clear %" PRIu64 "-%" PRIu64 " (%" PRIu64 "); back-to-back pairs:",
                clearing.count ? clearing.min : 0, clearing.max, clearing.count);
    for (int p = 0; p < pairs; ++p) std::printf(" %s %d", pair_names[p], pair_count[p]);
    std::printf("; reads checked %d\n", reads_checked);
  }

 private:
  struct Last {
    bool valid = false, write = false;
    uint32_t addr = 0;
    int row = 0;
  };
  bool burst = false;
  uint64_t last_done = kNever;
  Last last;

  static Kind kind_of(bool write, uint32_t addr) {
    addr &= 0xFFFCu;
    if (part_cell(addr)) return write ? part_write : part_read;
    if (addr % 8) return write ? side_write : side_read;
    return write ? word_write : word_read;
  }

  void classify(bool write, uint32_t addr, int row, bool err) {
    addr &= 0xFFFCu;
    Last now{!err, write, addr, row};
    if (burst && last.valid && now.valid) {
      if (last.write && last.addr == kRow && lane_cell(addr)) ++pair_count[row_then_window];
      if (last.write && lane_cell(last.addr) && lane_cell(addr) && last.row == row) {
        int lane_a = static_cast<int>((last.addr - 0x9000) / 8), lane_b = static_cast<int>((addr - 0x9000) / 8);
        if (last.addr == addr) ++pair_count[write ? waw_word : raw_word];
        else if (lane_a == lane_b) ++pair_count[write ? waw_half : raw_half];
        else if (lane_a - lane_b == 1 || lane_b - lane_a == 1) ++pair_count[write ? waw_lane : raw_lane];
      }
      if (last.write && part_cell(last.addr) && part_cell(addr)) {
        int entry_a = static_cast<int>((last.addr - 0x9400) / 16), entry_b = static_cast<int>((addr - 0x9400) / 16);
        if (entry_a - entry_b <= 1 && entry_b - entry_a <= 1) ++pair_count[write ? waw_part : raw_part];
      }
    }
    last = now;
  }
};

}  // namespace

// spy_window_timing: window accesses back to back, within the bound from their setup phase, at the end of
// the clear after reset, at the end of a run and of a disarm, and in random sequences
void test_spy_window_timing(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  Bench bench(env);
  env.generator = [&env](Event& ev, uint64_t) { traffic(env, ev); };
  auto configure = [&] {
    standard_thresholds(env);
    env.menu_accept_all();
  };
  env.start(configure);
  bench.orbits(env.grid_index(env.next_grid(env.now() + 1)) + 1);
  env.run_crossings(kPeriod + 2);
  auto here = [&] { return bench.here(); };
  ApbResult settled = bench.rd(kStatus, "after the start");
  env.expect(!(settled.rdata & kClearing), here(), "SPY_STATUS buffer clearing after the start", 0, 1);

  // the end of the clear after reset, to the cycle, from polls of opposite phase after two resets
  std::array<uint64_t, 2> first_done{};
  for (int pass = 0; pass < 2; ++pass) {
    bench.fill();
    env.reset(kResetCycles);
    bench.clear_done = kNever;
    uint64_t release = env.reset_release();
    env.run(static_cast<uint64_t>(pass));
    bench.begin();
    ApbResult r = bench.rd(kStatus, "poll of the clear");
    env.expect(r.setup == release + 2 + static_cast<uint64_t>(pass), here(), "first poll setup after reset",
               release + 2 + static_cast<uint64_t>(pass), r.setup);
    env.expect((r.rdata & kClearing) != 0, here(), "SPY_STATUS buffer clearing in the first poll", 1, 0);
    uint64_t limit = env.now() + 2 * kClearAccessCycles;
    while ((r.rdata & kClearing) && env.now() < limit) r = bench.rd(kStatus, "poll of the clear");
    env.expect(!(r.rdata & kClearing), here(), "SPY_STATUS buffer clearing ends", 0, 1);
    first_done[pass] = r.setup - release;
    bench.pattern(static_cast<int>(g.uniform(0, 6)), "right after the poll showed the clear done");
    bench.end();
  }
  uint64_t first = std::min(first_done[0], first_done[1]);
  uint64_t gap = std::max(first_done[0], first_done[1]) - first;
  env.expect(gap == 1, here(), "first setups showing the clear done after equal resets, polled at opposite phases, apart",
             1, gap);
  env.expect(first >= 5, here(), "first setup showing the clear done, from the reset release", 5, first);

  // a window access in the first cycle that sees the clear done and in the last that sees it running
  for (int pass = 0; pass < 2 && gap == 1 && first >= 5; ++pass) {
    bench.fill();
    env.reset(kResetCycles);
    uint64_t release = env.reset_release();
    bench.clear_done = release + first;
    uint64_t target = release + first - static_cast<uint64_t>(pass);
    std::string when = pass == 0 ? "in the first cycle after the clear" : "in the last cycle of the clear";
    env.run_to(target - 2);
    bench.begin();
    ApbResult s = bench.rd(kStatus, "two cycles before the window access " + when);
    env.expect((s.rdata & kClearing) != 0, here(), "SPY_STATUS buffer clearing two cycles before the access " + when,
               1, 0);
    int lane = bench.filled_lane;
    ApbResult r = pass == 0 ? bench.rd(word_addr(lane), "row 0 " + when)
                            : bench.wr(word_addr(lane), g.uniform(1, 0xFFFFFFFFu), "row 0 " + when);
    env.expect(r.setup == target, here(), "window access setup " + when, target, r.setup);
    env.expect(!r.err, here(), "window access " + when + " pslverr_o", 0, 1);
    bench.rd(word_addr(lane), when);
    bench.wr(side_addr(lane), g.uniform(0, 0xFFFFFFFFu), when);
    bench.rd(side_addr(lane), when);
    bench.rd(part_addr(static_cast<int>(g.uniform(0, kEntries - 1)), static_cast<int>(g.uniform(0, 2))), when);
    bench.pattern(static_cast<int>(g.uniform(0, 6)), when);
    bench.end();
    ApbResult after = bench.rd(kStatus, "after the accesses " + when);
    env.expect(!(after.rdata & kClearing), here(), "SPY_STATUS buffer clearing after the accesses " + when, 0, 1);
  }

  // back to traffic, the configuration through a swap at the next marker
  configure();
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  env.run_crossings(kPeriod + 2);

  // every pattern back to back in idle, twice
  for (int rep = 0; rep < 2; ++rep)
    for (int p = 0; p < 7; ++p) {
      bench.begin();
      bench.pattern(p, "in idle");
      bench.end();
      env.run(g.uniform(0, 3));
    }

  // the first done cycle after a run, whose last row is written in the cycle before
  for (int pass = 0; pass < 2; ++pass) {
    int count = static_cast<int>(g.uniform(1, 3));
    int row = 10 * count - 1;
    std::string name = "first done cycle after a run of " + std::to_string(count);
    bench.arm(static_cast<uint16_t>(g.uniform(0, kPeriod - 1)), count, row, name);
    bool taken = bench.wait_taken(count, 10 * (2 * kPeriod + count + 4));
    env.expect(taken, here(), "run took its crossings, " + name, 1, 0);
    if (!taken) continue;
    const Xing* x = env.xing_by_index(env.model.spy_run().back());
    env.expect(x != nullptr, here(), "last crossing of the run seen, " + name, 1, 0);
    if (!x) continue;
    bench.from_boundary(x->t + 24, done, running, (pass + env.opt.seed) % 2 == 1, row, name);
  }

  // the first idle cycle after a disarm in a run and after one before the run's start
  for (int pass = 0; pass < 2; ++pass) {
    bool in_run = pass == 0;
    int k = static_cast<int>(g.uniform(1, 4));
    int row = in_run ? 10 * k - 1 : static_cast<int>(g.uniform(0, kRows - 1));
    std::string name = in_run ? "first idle cycle after a disarm in the run's crossing " + std::to_string(k)
                              : "first idle cycle after a disarm while armed";
    bench.arm(static_cast<uint16_t>(in_run ? g.uniform(0, kPeriod - 1) : kPeriod - 1), 12, row, name);
    uint64_t b;
    if (in_run) {
      bool taken = bench.wait_taken(k, 10 * (2 * kPeriod + k + 4));
      env.expect(taken, here(), "run took its crossings, " + name, 1, 0);
      if (!taken) continue;
      const Xing* x = env.xing_by_index(env.model.spy_run().back());
      env.expect(x != nullptr, here(), "last crossing taken seen, " + name, 1, 0);
      if (!x) continue;
      b = x->t + 24;
      // the DISARM completes two cycles or more before b, so it takes effect at b
      uint64_t latest = b - 3, setup = std::max(env.now(), latest - g.uniform(0, 5));
      env.expect(setup <= latest, here(), "room for the DISARM, " + name, latest, setup);
      env.run_to(setup);
    } else {
      env.run(g.uniform(0, 20));
    }
    ApbResult r = env.write(kCtrl, kDisarm);
    env.expect(!r.err, here(), "DISARM pslverr_o, " + name, 0, 1);
    if (!in_run) {
      uint64_t n = env.grid_index(r.done) - 2;
      while (env.grid(n) + 14 < r.done + 2) ++n;
      b = env.grid(n) + 14;
    }
    env.expect(r.done + 2 <= b, here(), "DISARM completion before its boundary, " + name, b - 2, r.done);
    bench.from_boundary(b, idle, in_run ? running : armed, (pass + env.opt.seed) % 2 == 0, row, name);
  }

  for (int burst = 0; burst < 8; ++burst) {
    bench.random_burst(static_cast<int>(g.uniform(30, 60)), "burst " + std::to_string(burst));
    env.run(g.uniform(0, 12));
  }

  bench.summary();
  for (int k = 0; k < kinds; ++k)
    env.expect(bench.cycles[k].count >= 10, here(), std::string("window accesses after the clear, ") + kind_names[k], 10,
               bench.cycles[k].count);
  for (int p = 0; p < pairs; ++p)
    env.expect(bench.pair_count[p] >= 4, here(), std::string("back-to-back pairs, ") + pair_names[p], 4,
               bench.pair_count[p]);
  env.expect(bench.clearing.count >= 1, here(), "window accesses set up while the clear runs", 1, bench.clearing.count);
  env.finish();
}

}  // namespace tb
