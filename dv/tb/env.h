#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <memory>
#include <string>
#include <vector>

#include "dut.h"
#include "eul_model.h"
#include "gen.h"
#include "lanes.h"
#include "link.h"
#include "ref.h"

namespace tb {

constexpr uint64_t kLatency = 96;
constexpr int kRecordBeats = eul::kRecordBeats;
constexpr int kWatchdogCycles = 400;
constexpr int kTableBound = 32;
constexpr int kSpyClearBound = 140;
constexpr int kSpyBound = 8;

struct Options {
  std::string test;
  uint64_t seed = 1;
  bool verbose = false;
  int max_errors = 20;
  std::string corrupt;   // harness self-check: corrupt one observation of this kind
};

enum class Ready { always, random, half, stalled };

struct ApbResult {
  bool err = false;
  uint32_t rdata = 0;
  uint64_t setup = 0, done = 0;
};

// one crossing as the harness expects it
struct Xing {
  uint64_t n = 0;       // strobe grid index
  uint64_t t = 0;       // start edge
  uint64_t index = 0;   // crossings since reset
  uint16_t xnum = 0;
  bool marker = false, resync = false, guarded = false;
  // trigger-enable by the harness's own rule, assuming the clear after reset still runs (low) or is done (high)
  bool trig_en_low = false, trig_en_high = false;
  bool parts_known = false;
  std::array<bool, kLanes> parts{};   // lanes taking part, from the harness's lane state
  int bank = 0;
  std::shared_ptr<const BankCfg> cfg;
};

struct SeenDecision {
  uint64_t cycle = 0, n = 0, index = 0;
  bool accept = false;
  uint16_t xnum = 0;
  uint64_t algo = 0;
};

using RecordBeats = std::array<uint64_t, kRecordBeats>;

class Failure : public std::exception {
 public:
  explicit Failure(std::string what) : what_(std::move(what)) {}
  const char* what() const noexcept override { return what_.c_str(); }

 private:
  std::string what_;
};

class Env {
 public:
  Env(const Options& options, std::unique_ptr<Dut> dut);
  ~Env();

  const Options& opt;
  Gen gen;
  eul::Model model;

  // time, edge by edge
  uint64_t now() const { return now_; }
  void step();
  void run(uint64_t cycles);
  void run_to(uint64_t edge);
  void run_crossings(uint64_t count) { run(10 * count); }
  uint64_t grid(uint64_t n) const { return t0_ + 10 * n; }
  uint64_t next_grid(uint64_t from, int phase = 0) const;
  uint64_t grid_index(uint64_t edge) const { return (edge - t0_) / 10; }
  const Dut& dut() const { return *dut_; }

  // pins
  void set_reset(bool low);
  void reset(int low_cycles = 4);
  uint64_t reset_release() const { return release_; }   // first edge sampled high
  void orbit_pulse(uint64_t edge, int hold = 1);
  void resync_pulse(uint64_t edge, int hold = 1);
  void marker_next(int phase = 0, int hold = 1);   // marker at the next crossing, returns nothing
  std::function<bool(uint64_t)> busy;
  std::set<uint64_t> strobe_flip;   // edges whose strobe is inverted, to make strobe errors
  std::array<int, kLanes> skew{};
  bool continuous = false;
  std::function<void(Event&, uint64_t)> generator;
  std::map<std::pair<uint64_t, int>, FrameFault> faults;
  Ready ready = Ready::always;
  double ready_p = 1.0;
  std::vector<std::pair<uint64_t, uint64_t>> stalls;

  // APB, blocking: the traffic goes on while an access waits
  ApbResult write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbResult read(uint32_t addr);
  ApbResult access(bool write, uint32_t addr, uint32_t data, uint8_t strb);
  ApbResult write_ok(uint32_t addr, uint32_t data);   // fails the test on PSLVERR

  // condition table layout, here and in the model; set before the first condition write
  uint32_t cond_addr(int index, int word) const;
  uint32_t cond_table_words() const { return 1024u; }
  void write_cond(int index, uint64_t word);
  void write_cond(int index, const eul::calc::CondWord& word);
  void write_algo(int algo, const std::array<int, 4>& cond, int veto, uint32_t truth, uint32_t prescale);
  void write_mask(uint64_t mask);
  void menu_accept_all();

  // standard start: reset, configure through the hook, marker, lanes locked
  void start(const std::function<void()>& configure = {}, int settle_crossings = 20);
  // drain the readout and run the end-of-test checks
  void finish();
  int held() const { return held_; }
  size_t accepts_waiting() const { return accepts_.size(); }

  // what was seen
  std::deque<Xing> xings;                 // crossings started, newest last
  std::vector<SeenDecision> decisions;    // every DUT decision
  std::vector<RecordBeats> records;       // every DUT record
  std::vector<uint64_t> record_n;         // grid index of each record's crossing
  std::function<void(const RecordBeats&, uint64_t n)> on_record;
  std::map<uint64_t, Event> events;       // recent crossings by grid index
  const Event* event(uint64_t n) const;
  // crossings played back from the spy buffer, by grid index: the lanes in playback, their held
  // status bits, and the event whose payloads those lanes deliver where the bit is set; the model's
  // playback and held status must agree
  struct Played {
    std::array<bool, kLanes> lanes{};
    std::array<bool, kLanes> parts{};
    Event event;
  };
  std::map<uint64_t, Played> played;
  const Xing* xing_by_index(uint64_t index) const;
  std::shared_ptr<BankCfg> cfg_now(int bank) const { return std::make_shared<BankCfg>(cfg_[bank]); }
  int shadow_bank() const { return 1 - active_; }
  const BankCfg& mirror(int bank) const { return cfg_[bank]; }
  bool guard() const { return guard_; }
  const LinkWatch& link() const { return link_; }
  uint64_t max_latency_seen = 0, min_latency_seen = ~0ull;
  uint64_t apb_table_worst = 0;
  uint64_t vetoes_rule = 0, vetoes_busy = 0, vetoes_held = 0;   // as the model saw them

  // checks
  std::function<void(const eul::CrossingResult&, const Event*)> on_crossing;
  // word-0 read of a crossing, once the harness knows its lanes taking part
  std::function<void(const Xing&)> on_word0;
  bool local_max_check = true;
  uint64_t local_max_checked = 0, local_max_skipped = 0;
  uint64_t trig_en_checked = 0, trig_en_rises = 0;
  void error(uint64_t crossing, const std::string& field, uint64_t expected, uint64_t got);
  void expect(bool ok, uint64_t crossing, const std::string& field, uint64_t expected, uint64_t got) {
    if (!ok) error(crossing, field, expected, got);
  }
  void note(const std::string& text);
  int errors() const { return errors_; }
  int assertion_failures() const { return assertion_failures_; }
  uint64_t first_assertion() const { return first_assertion_; }
  std::string where(uint64_t crossing) const;

 private:
  void crossing_start(uint64_t e);
  void grid_edge(uint64_t e);
  bool orbit_level(uint64_t e) const;
  bool resync_level(uint64_t e) const;
  bool ready_level(uint64_t e);
  void build_frames(uint64_t n, bool live, uint16_t xnum);
  void check_decision(uint64_t e);
  void check_beat(uint64_t e, bool tready);
  void check_apb(uint64_t e, const DutIn& in);
  void model_crossing(const eul::CrossingResult& x);
  void mirror_write(uint32_t addr, uint32_t data, uint8_t strb);
  void flush_in_flight();
  void corrupt_output(uint64_t e);
  bool corrupted_ = false;

  std::unique_ptr<Dut> dut_;
  DutOut out_;
  uint64_t now_ = 0;
  uint64_t t0_ = 3;
  int errors_ = 0;
  int assertion_failures_ = 0;
  uint64_t first_assertion_ = 0;

  bool rst_low_ = true;
  bool rst_seen_ = false;
  uint64_t release_ = 0;
  bool released_ = false;
  std::vector<std::pair<uint64_t, uint64_t>> orbit_pulses_, resync_pulses_;

  // harness view of the block
  bool started_ = false;
  uint64_t index_ = 0;
  uint16_t xnum_ = 0;
  uint16_t free_xnum_ = 0;
  bool marker_pend_ = false, resync_pend_ = false;
  bool guard_ = true;
  uint64_t guard_until_ = 0;      // a marker must be at or after this grid index to end the guard
  bool idle_ = true;
  uint64_t idle_from_ = ~0ull;
  uint64_t idle_min_marker_ = 0;
  std::deque<Xing> in_flight_;
  uint64_t last_l1a_ = 0;

  // configuration mirror
  BankCfg cfg_[2];
  int active_ = 0;
  bool swap_req_ = false;
  bool swap_was_pending_ = false;
  uint64_t swap_cycle_ = 0;

  // frames by grid index
  struct FrameSet {
    std::array<Frame, kLanes> frame{};
    std::array<uint16_t, kLanes> valid{};   // bit k: word k valid
  };
  std::map<uint64_t, FrameSet> frames_;

  // APB master
  struct Apb {
    bool busy = false, access = false, done = false;
    bool write = false;
    uint32_t addr = 0, data = 0;
    uint8_t strb = 0;
    ApbResult result;
  } apb_;

  // stream sink and records
  int beat_ = 0;
  RecordBeats partial_{};
  bool hold_valid_ = false;
  uint64_t hold_data_ = 0;
  bool hold_last_ = false;
  std::deque<SeenDecision> accepts_;     // waiting for their records
  std::deque<uint64_t> accept_index_;    // recent accepted crossing indices, for the rules
  int held_ = 0, held_prev_ = 0;
  bool have_event_number_ = false;
  uint32_t event_number_ = 0;
  std::deque<uint64_t> number_restart_;   // first L1A cycle counted after each CNT_CLEAR

  // harness lane state
  LinkWatch link_;
  std::array<bool, kLanes> lane_en_{};
  bool ready_before_ = false;
  bool swap_seen_clear_ = false;   // the design has shown the pending swap done inside the copy window
  bool te_low_prev_ = false, te_high_prev_ = false, resync_prev_ = false;
  bool busy_prev_ = false;
  uint64_t spy_clear_end_ = ~0ull;   // from this setup cycle on the spy buffer clear is known to be done
};

Event play_event(const Event& live, const Env::Played& play);

// test registry
using TestFn = std::function<void(Env&)>;
struct TestCase {
  const char* name;
  TestFn fn;
};
const std::vector<TestCase>& tests();

}  // namespace tb
