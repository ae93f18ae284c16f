#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Veul_lnk.h"
#include "lnk_ref.h"
#include "verilated.h"

namespace {

using lnkref::kCycles;
using lnkref::kFrameWords;
using lnkref::kLanes;
using lnkref::kMaxSkew;
using lnkref::LaneStatus;
using lnkref::Link;
using lnkref::Tag;
using lnkref::Word;

// port layouts
constexpr int kWordW = 35;
constexpr int kPayloadW = 32;
constexpr int kRowHdrLsb = kLanes * kPayloadW;
constexpr int kErrTagLsb = kLanes;
constexpr int kStatusW = 23;
constexpr int kXingStart = 16;
constexpr int kXingResync = 15;

constexpr int kRing = 64;
constexpr int kStableCycles = 4;
constexpr int64_t kWatchdogCycles = 400000;

template <class W>
void put(W& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    if ((v >> i) & 1u)
      w[b / 32] |= (1u << (b % 32));
    else
      w[b / 32] &= ~(1u << (b % 32));
  }
}

template <class W>
uint64_t get(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v |= uint64_t((w[b / 32] >> (b % 32)) & 1u) << i;
  }
  return v;
}

uint32_t pack_tag(const Tag& tag) {
  return (static_cast<uint32_t>(tag.xnum) << 3) | (tag.first << 2) | (tag.bank << 1) | tag.trig_en;
}

enum class Mode { Alive, Dead, Garbage };

enum Fault { NoFault, CrcFault, SlipFault, StartFault, ValidFault, NumFaults };

// random traffic, or error-free lanes hunting after markers next to a
// crossing numbered 0
enum class Case { Random, Twin, Wrap };

// lanes lock after the marker and hold the lock up to the resync or the end
// of the run
struct Segment {
  int64_t marker;
  int64_t resync;
};

struct Lane {
  int skew = 0;
  int next_skew = -1;
  Mode mode = Mode::Alive;
  int64_t mode_until = 0;
  std::array<Word, kRing> future{};
  std::array<int64_t, kRing> future_at{};
  std::array<Word, kRing> driven{};
  std::array<bool, kRing> bad{};
};

class Bench {
 public:
  Bench(uint64_t seed, int64_t crossings, Case kind);
  int run();

 private:
  uint64_t rand(uint64_t n) { return n ? rng_() % n : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  void tick();
  void plan_crossing(int64_t n);
  void write_frame(int l, int64_t n, bool& bad);
  Word pin_word(int l, int64_t t);
  void drive_controls();
  bool read_phase(int64_t t, int before) const;
  bool cnt_clear_safe(int64_t t) const;
  void compare();
  void mismatch(const char* what, int lane, uint64_t expect, uint64_t got);
  void directed(int64_t n);
  void schedule();
  void check_clean();
  int summary();
  int summary_clean();

  std::mt19937_64 rng_;
  uint64_t seed_;
  int64_t crossings_;
  Case case_;
  std::string label_;
  std::vector<int64_t> markers_;
  std::vector<int64_t> resyncs_;
  std::map<int64_t, int> jumps_;
  std::vector<Segment> segments_;
  std::map<std::string, int64_t> tally_;
  std::unique_ptr<Veul_lnk> top_;
  Link ref_;
  int64_t t_ = 0;
  int64_t t0_ = 0;
  int64_t next_marker_ = 3;
  int64_t last_resync_ = -100;
  int xnum_ = 0;
  std::array<Lane, kLanes> lane_{};
  std::array<bool, kLanes> en_{};
  std::array<bool, kLanes> clr_{};
  bool cnt_clear_ = false;
  std::vector<std::pair<int64_t, int>> forced_clr_;
  std::vector<std::pair<int64_t, int>> forced_en_;
  std::vector<int64_t> forced_cnt_clear_;
  std::vector<std::pair<int64_t, int>> forced_fault_;
  std::array<std::array<LaneStatus, kStableCycles>, kLanes> status_hist_{};
  int64_t errors_ = 0;
  int64_t checks_ = 0;
  int64_t status_checks_ = 0;
  int64_t takes_checked_ = 0;
  int64_t lanes_taking_ = 0;
  int64_t err_bits_seen_ = 0;
  int64_t lane_err_checks_ = 0;
  int64_t ready_cycles_ = 0;
  int64_t cnt_clears_ = 0;
  int64_t en_changes_ = 0;
  int64_t clr_pulses_ = 0;
  std::array<int64_t, NumFaults> faults_{};
  int tie_lane_ = -1;
  int64_t lock_checks_ = 0;
  int64_t row_checks_ = 0;
  std::array<int64_t, kLanes> locked_since_{};
};

Bench::Bench(uint64_t seed, int64_t crossings, Case kind)
    : rng_(seed), seed_(seed), crossings_(crossings), case_(kind) {
  locked_since_.fill(-1);
  if (kind == Case::Twin) label_ = " twin";
  if (kind == Case::Wrap) label_ = " wrap";
  schedule();
}

void Bench::schedule() {
  // markers at 1 and 2 from reset make three crossings numbered 0, and the
  // last pair comes with its first marker ahead of the lock drop
  if (case_ == Case::Twin) {
    crossings_ = 55;
    markers_ = {1, 2, 17, 18, 36, 37};
    resyncs_ = {15, 35};
    segments_ = {{2, 15}, {18, 35}, {37, 55}};
  }

  // the numbers jump ahead while the link is unaligned after a resync, so
  // that 4095 and the wrap come within a short run. The first marker after
  // a wrap follows the crossing numbered 0, and the second falls on it.
  if (case_ == Case::Wrap) {
    crossings_ = 50;
    markers_ = {3, 18, 34};
    resyncs_ = {12, 30};
    jumps_ = {{14, 4093}, {32, 4094}};
    segments_ = {{3, 12}, {18, 30}, {34, 50}};
  }
}

void Bench::mismatch(const char* what, int lane, uint64_t expect, uint64_t got) {
  ++errors_;
  ++tally_[what];
  if (errors_ <= 20) {
    int64_t n = t_ >= t0_ ? (t_ - t0_) / kCycles : -1;
    std::printf("MISMATCH seed %llu%s cycle %lld crossing %lld lane %d %s: expected 0x%llx got 0x%llx\n",
                static_cast<unsigned long long>(seed_), label_.c_str(), static_cast<long long>(t_),
                static_cast<long long>(n), lane, what, static_cast<unsigned long long>(expect),
                static_cast<unsigned long long>(got));
  }
}

bool Bench::read_phase(int64_t t, int before) const {
  // true when a word-0 read falls in cycles t to t + before
  for (int d = 0; d <= before; ++d) {
    int64_t r = t + d - t0_ - lnkref::kReadDelay;
    if (r >= 0 && r % kCycles == 0) return true;
  }
  return false;
}

void Bench::write_frame(int l, int64_t n, bool& bad) {
  Lane& ln = lane_[l];
  std::array<Word, kFrameWords> w;
  for (Word& x : w) {
    x.data = rng_() & 0xFFFFFFFFull;
    x.valid = true;
  }
  int xnum = ref_.tag(n).xnum;
  Fault fault = NoFault;
  if (case_ == Case::Random && !ref_.resync_at(n) && chance(0.004)) fault = static_cast<Fault>(1 + rand(NumFaults - 1));
  if (!ref_.resync_at(n) && l == tie_lane_ && (n == 60 || n == 140)) fault = CrcFault;
  for (auto& [at, lane] : forced_fault_)
    if (at == n && lane == l && !ref_.resync_at(n)) fault = CrcFault;
  if (fault == SlipFault) xnum = (xnum + 1 + static_cast<int>(rand(4095))) & lnkref::kXnumMask;
  lnkref::seal_frame(w.data(), xnum);

  // a crc bit at the start position of words 5 to 9 can start a false
  // candidate that hides the next frame, so the directed cases draw again,
  // although the crossing-number bits of words 1 to 4 can still start one
  auto crc_start = [&w] {
    return std::any_of(w.begin() + 5, w.end(), [](const Word& x) { return (x.data >> 32) & 1u; });
  };
  while (case_ != Case::Random && crc_start()) {
    for (Word& x : w) x.data = rng_() & 0xFFFFFFFFull;
    lnkref::seal_frame(w.data(), xnum);
  }

  if (fault == CrcFault) {
    int k = static_cast<int>(rand(kFrameWords));
    int b = static_cast<int>(rand(kWordW));
    if (k == 0 && b == 32) b = 0;
    w[k].data ^= 1ull << b;
  } else if (fault == StartFault) {
    uint32_t side = lnkref::frame_side(w.data()) & ~1u & 0x3FFF;
    lnkref::place_side(w.data(), side);
    lnkref::place_side(w.data(), side | (static_cast<uint32_t>(lnkref::frame_crc(w.data())) << 14));
  } else if (fault == ValidFault) {
    w[rand(kFrameWords)].valid = false;
  }
  faults_[fault] += fault != NoFault;
  bad = fault != NoFault;
  for (int k = 0; k < kFrameWords; ++k) {
    int64_t at = t0_ + kCycles * n + ln.skew + k;
    ln.future[at % kRing] = w[k];
    ln.future_at[at % kRing] = at;
  }
}

void Bench::plan_crossing(int64_t n) {
  Tag tag;
  bool resync = false;
  bool marker = false;
  if (case_ == Case::Random) {
    marker = n == next_marker_;
    if (marker) next_marker_ = n + 15 + static_cast<int64_t>(rand(36));

    // resync, with a marker close behind it
    bool forced = n == 200 && n + 30 < crossings_;
    if (forced || (n > 20 && n - last_resync_ > 12 && n + 30 < crossings_ && chance(1.0 / 120))) {
      resync = true;
      last_resync_ = n;
      int after = forced ? 1 : static_cast<int>(rand(6));
      if (after <= 1) {
        // a marker at the resync or the one after it keeps the guard
        if (after == 0) marker = true;
        if (after == 1) next_marker_ = n + 1;
      } else {
        next_marker_ = n + after;
      }
      for (int l = 0; l < kLanes; ++l)
        if (l != tie_lane_ && chance(0.3)) lane_[l].next_skew = static_cast<int>(rand(kMaxSkew + 1));
    }
    if (n == 0) marker = false;
    xnum_ = (n == 0 || marker) ? 0 : (xnum_ + 1) & lnkref::kXnumMask;
  } else {
    marker = std::count(markers_.begin(), markers_.end(), n) > 0;
    resync = std::count(resyncs_.begin(), resyncs_.end(), n) > 0;
    auto jump = jumps_.find(n);
    if (n == 0 || marker)
      xnum_ = 0;
    else if (jump != jumps_.end())
      xnum_ = jump->second;
    else
      xnum_ = (xnum_ + 1) & lnkref::kXnumMask;
  }
  tag.xnum = xnum_;
  tag.first = marker;
  tag.bank = rand(2);
  tag.trig_en = rand(2);
  if (case_ == Case::Random) directed(n);
  ref_.start_crossing(tag, resync);

  // skews change from the crossing after a resync
  if (n > 0 && ref_.resync_at(n - 1))
    for (Lane& ln : lane_)
      if (ln.next_skew >= 0) {
        ln.skew = ln.next_skew;
        ln.next_skew = -1;
      }

  // links that die, babble or come back
  for (int l = 0; l < kLanes; ++l) {
    Lane& ln = lane_[l];
    if (ln.mode != Mode::Alive && n >= ln.mode_until) ln.mode = Mode::Alive;
    if (case_ == Case::Random && ln.mode == Mode::Alive && n > 10 && l != tie_lane_ && !ref_.resync_at(n) &&
        chance(1.0 / 1500)) {
      ln.mode = chance(0.5) ? Mode::Dead : Mode::Garbage;
      ln.mode_until = n + 2 + static_cast<int64_t>(rand(12));
    }
    bool bad = true;
    if (ln.mode == Mode::Alive) write_frame(l, n, bad);
    ln.bad[n % kRing] = bad;
  }
}

void Bench::directed(int64_t n) {
  // error and clear in one cycle: the frame's last word lands on the word-0
  // read of its own crossing (skew 5), where the clear is due and is lost
  if (tie_lane_ >= 0 && (n == 60 || n == 140) && n + 5 < crossings_) {
    int64_t read = t0_ + kCycles * n + lnkref::kReadDelay;
    forced_clr_.emplace_back(read - 1, tie_lane_);
  }

  // a count clear shortly before and after a frame error; the exact cycle of
  // the clear against the error depends on when the register block raises
  // cnt_clear_i, so the bench keeps more than three cycles away from it
  if (n % 100 == 70 && n + 5 < crossings_) {
    int l = static_cast<int>(rand(kLanes));
    for (int tries = 0; tries < 20 && !(ref_.locked(l) && lane_[l].mode == Mode::Alive); ++tries)
      l = static_cast<int>(rand(kLanes));
    int64_t last = t0_ + kCycles * (n + 1) + lane_[l].skew + kFrameWords - 1;
    forced_fault_.emplace_back(n + 1, l);
    forced_cnt_clear_.push_back((n / 100) % 2 ? last + 4 : last - 4);
  }

  // clears and enables written right at the read boundary
  if (n % 50 == 25 && n + 5 < crossings_) {
    int64_t read = t0_ + kCycles * n + lnkref::kReadDelay;
    int l = static_cast<int>(rand(kLanes));
    for (int tries = 0; tries < 20 && !ref_.status(l).error; ++tries) l = static_cast<int>(rand(kLanes));
    forced_clr_.emplace_back(read - 1, l);
    forced_clr_.emplace_back(read + kCycles, (l + 1) % kLanes);
    forced_en_.emplace_back(read - 1, static_cast<int>(rand(kLanes)));
    forced_en_.emplace_back(read + kCycles, static_cast<int>(rand(kLanes)));
  }
}

Word Bench::pin_word(int l, int64_t t) {
  Lane& ln = lane_[l];
  Word w;
  if (ln.future_at[t % kRing] == t) {
    w = ln.future[t % kRing];
  } else {
    w.data = rng_() & ((1ull << kWordW) - 1);
    w.valid = ln.mode == Mode::Garbage;
  }
  ln.future_at[t % kRing] = -1;
  ln.driven[t % kRing] = w;
  return w;
}

bool Bench::cnt_clear_safe(int64_t t) const {
  for (int l = 0; l < kLanes; ++l) {
    if (!ref_.locked(l)) continue;
    const Lane& ln = lane_[l];
    LaneStatus s = ref_.status(l);
    if (s.skew != ln.skew || ln.mode != Mode::Alive) return false;
    for (int64_t e = t - 3; e <= t + 3; ++e) {
      int64_t start = e - ln.skew - (kFrameWords - 1) - t0_;
      if (start >= 0 && start % kCycles == 0 && ln.bad[(start / kCycles) % kRing]) return false;
    }
  }
  return true;
}

void Bench::drive_controls() {
  clr_.fill(false);
  cnt_clear_ = false;
  if (case_ != Case::Random) return;
  bool boundary = read_phase(t_, 2);

  for (auto& [at, l] : forced_clr_)
    if (at == t_) clr_[l] = true;
  for (auto& [at, l] : forced_en_)
    if (at == t_) {
      en_[l] = !en_[l];
      ++en_changes_;
    }

  if (!boundary && t_ > t0_) {
    if (chance(1.0 / 30)) {
      int l = static_cast<int>(rand(kLanes));
      for (int tries = 0; tries < 8 && !ref_.status(l).error; ++tries) l = static_cast<int>(rand(kLanes));
      clr_[l] = true;
    }
    if (chance(1.0 / 150)) {
      int l = static_cast<int>(rand(kLanes));
      int off = static_cast<int>(std::count(en_.begin(), en_.end(), false));
      if (!en_[l] || off < 6) {
        en_[l] = !en_[l];
        ++en_changes_;
      }
    }
  }
  bool want_clear = chance(1.0 / 800);
  for (int64_t at : forced_cnt_clear_)
    if (at == t_) want_clear = true;
  if (want_clear && cnt_clear_safe(t_)) cnt_clear_ = true;
  clr_pulses_ += std::count(clr_.begin(), clr_.end(), true);
  cnt_clears_ += cnt_clear_;
}

void Bench::compare() {
  // aligned rows
  int64_t since = t_ - t0_ - lnkref::kReadDelay - 2;
  uint64_t hdr_valid = get(top_->row_o, kRowHdrLsb + 19, 1);
  while (!ref_.takes.empty() && ref_.takes.front().crossing * kCycles + kFrameWords <= since)
    ref_.takes.pop_front();
  bool want_row = since >= 0 && !ref_.takes.empty() && ref_.takes.front().crossing == since / kCycles;
  ++checks_;
  if (hdr_valid != want_row) mismatch("row_o.hdr.valid", -1, want_row, hdr_valid);
  if (want_row) {
    const lnkref::Take& take = ref_.takes.front();
    int k = static_cast<int>(since % kCycles);
    int64_t tn = t0_ + kCycles * take.crossing;
    if (k == 0) {
      ++takes_checked_;
      lanes_taking_ += std::count(take.part.begin(), take.part.end(), true);
    }
    uint64_t row = get(top_->row_o, kRowHdrLsb + 15, 4);
    uint64_t tag = get(top_->row_o, kRowHdrLsb, 15);
    if (row != static_cast<uint64_t>(k)) mismatch("row_o.hdr.row", -1, k, row);
    if (tag != pack_tag(ref_.tag(take.crossing))) mismatch("row_o.hdr.tag", -1, pack_tag(ref_.tag(take.crossing)), tag);
    for (int l = 0; l < kLanes; ++l) {
      uint64_t want = 0;
      if (take.part[l]) want = lane_[l].driven[(tn + take.skew[l] + k) % kRing].data & 0xFFFFFFFFull;
      uint64_t got = get(top_->row_o, l * kPayloadW, kPayloadW);
      if (got != want) mismatch("row_o payload", l, want, got);
    }
  }

  // lane errors of each crossing
  int64_t err_since = t_ - t0_ - 25;
  bool want_err = err_since >= 0 && err_since % kCycles == 0 && !ref_.lane_errs.empty() &&
                  ref_.lane_errs.front().first == err_since / kCycles;
  uint64_t err_valid = get(top_->lane_err_o, kErrTagLsb + 15, 1);
  if (err_valid != want_err) mismatch("lane_err_o.valid", -1, want_err, err_valid);
  if (want_err) {
    ++lane_err_checks_;
    auto [n, bits] = ref_.lane_errs.front();
    ref_.lane_errs.pop_front();
    uint64_t tag = get(top_->lane_err_o, kErrTagLsb, 15);
    if (tag != pack_tag(ref_.tag(n))) mismatch("lane_err_o.tag", -1, pack_tag(ref_.tag(n)), tag);
    for (int l = 0; l < kLanes; ++l) {
      uint64_t got = get(top_->lane_err_o, l, 1);
      err_bits_seen_ += got;
      if (got != bits[l]) mismatch("lane_err_o.err", l, bits[l], got);
    }
  }

  // link ready, away from the cycles where the alignment changes
  if (t_ - ref_.alignment_change() > 3) {
    bool want = ref_.ready();
    ready_cycles_ += want;
    if (top_->ready_o != want) {
      mismatch("ready_o", -1, want, top_->ready_o);
      if (std::getenv("LNK_DEBUG"))
        for (int l = 0; l < kLanes; ++l)
          std::printf("  lane %d en %d ref locked %d rtl status 0x%llx\n", l, en_[l], ref_.locked(l),
                      static_cast<unsigned long long>(get(top_->lane_status_o, l * kStatusW, kStatusW)));
    }
  }

  // lane status once the reference has held it for a few cycles
  for (int l = 0; l < kLanes; ++l) {
    auto& hist = status_hist_[l];
    std::rotate(hist.begin(), hist.begin() + 1, hist.end());
    hist[kStableCycles - 1] = ref_.status(l);
    bool stable = std::all_of(hist.begin(), hist.end(), [&](const LaneStatus& s) {
      return s.locked == hist[0].locked && s.skew == hist[0].skew && s.masked == hist[0].masked &&
             s.error == hist[0].error && s.err_cnt == hist[0].err_cnt;
    });
    if (!stable) continue;
    const LaneStatus& want = hist[0];
    uint64_t raw = get(top_->lane_status_o, l * kStatusW, kStatusW);
    LaneStatus got;
    got.err_cnt = static_cast<int>(raw & 0xFFFF);
    got.error = (raw >> 16) & 1u;
    got.masked = (raw >> 17) & 1u;
    got.locked = (raw >> 18) & 1u;
    got.skew = static_cast<int>((raw >> 19) & 0xF);
    ++status_checks_;
    if (got.locked != want.locked) mismatch("lane_status_o.locked", l, want.locked, got.locked);
    if (want.locked && got.skew != want.skew) mismatch("lane_status_o.skew", l, want.skew, got.skew);
    if (got.masked != want.masked) mismatch("lane_status_o.masked", l, want.masked, got.masked);
    if (got.error != want.error) mismatch("lane_status_o.error", l, want.error, got.error);
    if (got.err_cnt != want.err_cnt) mismatch("lane_status_o.err_cnt", l, want.err_cnt, got.err_cnt);
  }

  if (case_ != Case::Random) check_clean();
}

void Bench::check_clean() {
  // no frame error, mask or count on any lane, and a lock only at the
  // lane's own skew
  for (int l = 0; l < kLanes; ++l) {
    uint64_t raw = get(top_->lane_status_o, l * kStatusW, kStatusW);
    bool locked = (raw >> 18) & 1u;
    uint64_t skew = (raw >> 19) & 0xF;
    if (raw & 0xFFFF) mismatch("clean lane_status_o.err_cnt", l, 0, raw & 0xFFFF);
    if ((raw >> 16) & 1u) mismatch("clean lane_status_o.error", l, 0, 1);
    if ((raw >> 17) & 1u) mismatch("clean lane_status_o.masked", l, 0, 1);
    if (locked && skew != static_cast<uint64_t>(lane_[l].skew))
      mismatch("clean lane_status_o.skew", l, lane_[l].skew, skew);
    if (!locked) locked_since_[l] = -1;
    if (locked && locked_since_[l] < 0) locked_since_[l] = t_;
  }
  if (get(top_->lane_err_o, kErrTagLsb + 15, 1))
    for (int l = 0; l < kLanes; ++l)
      if (get(top_->lane_err_o, l, 1)) mismatch("clean lane_err_o.err", l, 0, 1);

  // every lane locked in the cycle before the lock drop, or at the end
  for (const Segment& seg : segments_) {
    int64_t last = seg.resync < crossings_ ? t0_ + kCycles * seg.resync + lnkref::kReadDelay - 1
                                           : t0_ + kCycles * crossings_ - 1;
    if (t_ != last) continue;
    for (int l = 0; l < kLanes; ++l) {
      ++lock_checks_;
      if (locked_since_[l] < 0) mismatch("clean lane_status_o.locked before the drop", l, 1, 0);
    }
  }

  // once a lane has shown its lock for 20 cycles, every crossing read up to
  // the resync carries its words at its own skew
  int64_t since = t_ - t0_ - lnkref::kReadDelay - 2;
  if (since < 0) return;
  int64_t n = since / kCycles;
  int k = static_cast<int>(since % kCycles);
  int64_t tn = t0_ + kCycles * n;
  for (const Segment& seg : segments_) {
    if (n <= seg.marker || n >= seg.resync) continue;
    for (int l = 0; l < kLanes; ++l) {
      if (locked_since_[l] < 0 || tn + lnkref::kReadDelay < locked_since_[l] + 20) continue;
      ++row_checks_;
      uint64_t want = lane_[l].driven[(tn + lane_[l].skew + k) % kRing].data & 0xFFFFFFFFull;
      uint64_t got = get(top_->row_o, l * kPayloadW, kPayloadW);
      if (got != want) mismatch("clean row_o payload", l, want, got);
    }
  }
}

void Bench::tick() {
  // crossing start
  int64_t n = -1;
  if (t_ >= t0_ && (t_ - t0_) % kCycles == 0) {
    n = (t_ - t0_) / kCycles;
    plan_crossing(n);
  }

  // crossing timebase, one cycle after the strobe
  if (t_ > t0_ && (t_ - t0_ - 1) % kCycles == 0) {
    int64_t m = (t_ - t0_ - 1) / kCycles;
    uint32_t x = pack_tag(ref_.tag(m));
    x |= static_cast<uint32_t>(ref_.resync_at(m)) << kXingResync;
    x |= 1u << kXingStart;
    top_->xing_i = x;
  } else {
    top_->xing_i &= ~(1u << kXingStart);
  }

  drive_controls();
  std::array<Word, kLanes> pins;
  for (int l = 0; l < kLanes; ++l) {
    pins[l] = pin_word(l, t_);
    put(top_->lane_data_i, l * kWordW, kWordW, pins[l].data);
    put(top_->lane_valid_i, l, 1, pins[l].valid);
    put(top_->lane_en_i, l, 1, en_[l]);
    put(top_->lane_err_clr_i, l, 1, clr_[l]);
  }
  top_->cnt_clear_i = cnt_clear_;

  if (ref_.trace >= 0 && (clr_[ref_.trace] || cnt_clear_))
    std::printf("  tb %lld lane %d clear %d count clear %d en %d\n", static_cast<long long>(t_), ref_.trace,
                clr_[ref_.trace], cnt_clear_, en_[ref_.trace]);
  ref_.step(t_, pins.data(), en_.data(), clr_.data(), cnt_clear_);

  top_->eval();
  compare();
  top_->clk_i = 1;
  top_->eval();
  top_->clk_i = 0;
  ++t_;
}

int Bench::run() {
  // reference self-check against the CRC of the specification
  const uint8_t check[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  if (lnkref::crc_bytes(check, 9) != 0x29B1) {
    std::printf("FAIL lnk seed %llu: reference CRC of 123456789 is not 0x29B1\n",
                static_cast<unsigned long long>(seed_));
    return 1;
  }

  top_ = std::make_unique<Veul_lnk>();
  if (const char* trace = std::getenv("LNK_TRACE")) ref_.trace = std::atoi(trace);
  en_.fill(true);

  // every skew from 0 to 12 on some lane, with calorimeter, track and muon lanes mixed in
  std::vector<int> order(kLanes);
  for (int l = 0; l < kLanes; ++l) order[l] = l;
  std::shuffle(order.begin(), order.end(), rng_);
  if (case_ == Case::Random) {
    for (int i = 0; i < kLanes; ++i)
      lane_[order[i]].skew = i <= kMaxSkew ? i : static_cast<int>(rand(kMaxSkew + 1));
    lane_[lnkref::kTrkLane0 + rand(8)].skew = 10 + static_cast<int>(rand(3));
    lane_[lnkref::kMuoLane0 + rand(4)].skew = 11;
    lane_[rand(64)].skew = 12;
    tie_lane_ = order[5];
    lane_[tie_lane_].skew = 5;
  } else {
    // three lanes at every skew, and half the lanes at 10 to 12
    for (int i = 0; i < kLanes; ++i)
      lane_[order[i]].skew = i < 3 * (kMaxSkew + 1) ? i % (kMaxSkew + 1) : kCycles + static_cast<int>(rand(3));
  }
  for (Lane& ln : lane_) ln.future_at.fill(-1);

  // links that come up late, dead or babbling
  for (int i = 0; i < 6 && case_ == Case::Random; ++i) {
    int l = static_cast<int>(rand(kLanes));
    if (l == tie_lane_) continue;
    Lane& ln = lane_[l];
    ln.mode = i % 2 ? Mode::Garbage : Mode::Dead;
    ln.mode_until = 5 + static_cast<int64_t>(rand(30));
  }

  // reset, then crossings from the first strobe
  t0_ = 8 + static_cast<int64_t>(rand(10));
  top_->clk_i = 0;
  top_->rst_ni = 0;
  top_->xing_i = 0;
  top_->cnt_clear_i = 0;
  // no playback: the spy buffer's selects are tested at the top level
  for (int l = 0; l < kLanes; ++l) {
    put(top_->play_i, l, 1, 0);
    put(top_->play_part_i, l, 1, 0);
    put(top_->play_word_i, l * 32, 32, 0);
  }
  top_->eval();
  for (int i = 0; i < 4; ++i) {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }
  top_->rst_ni = 1;
  // the directed cases run to the end, to show every check that fails
  int64_t end = t0_ + kCycles * crossings_;
  while (t_ < end && (errors_ == 0 || case_ != Case::Random)) {
    if (t_ >= kWatchdogCycles) {
      std::printf("FAIL lnk seed %llu%s: watchdog at cycle %lld\n", static_cast<unsigned long long>(seed_),
                  label_.c_str(), static_cast<long long>(t_));
      return 1;
    }
    if (Verilated::gotFinish()) {
      std::printf("FAIL lnk seed %llu%s: $finish or assertion at cycle %lld\n",
                  static_cast<unsigned long long>(seed_), label_.c_str(), static_cast<long long>(t_));
      return 1;
    }
    tick();
  }
  return case_ == Case::Random ? summary() : summary_clean();
}

int Bench::summary() {
  std::printf("lnk seed %llu: %lld crossings, %lld cycles, %lld locks, %lld drops, %lld lane errors "
              "(crc %lld, slip %lld, start %lld, valid %lld), %lld error bits seen\n",
              static_cast<unsigned long long>(seed_), static_cast<long long>(crossings_),
              static_cast<long long>(t_), static_cast<long long>(ref_.locks), static_cast<long long>(ref_.drops),
              static_cast<long long>(ref_.errors), static_cast<long long>(ref_.err_crc),
              static_cast<long long>(ref_.err_slip), static_cast<long long>(ref_.err_start),
              static_cast<long long>(ref_.err_valid), static_cast<long long>(err_bits_seen_));
  std::printf("lnk seed %llu: faults sent: %lld crc, %lld slip, %lld start, %lld valid\n",
              static_cast<unsigned long long>(seed_), static_cast<long long>(faults_[CrcFault]),
              static_cast<long long>(faults_[SlipFault]), static_cast<long long>(faults_[StartFault]),
              static_cast<long long>(faults_[ValidFault]));
  std::printf("lnk seed %llu: %lld bad-phase marks, %lld all-marked resets, %lld crossing-number fails, "
              "%lld clears that unmasked, %lld masked takes, %lld takes, %lld lanes taking part, "
              "%lld ready cycles, %lld status checks, %lld count clears, %lld enable changes, %lld clear pulses\n",
              static_cast<unsigned long long>(seed_), static_cast<long long>(ref_.marks),
              static_cast<long long>(ref_.mark_resets), static_cast<long long>(ref_.xnum_fails),
              static_cast<long long>(ref_.err_clears), static_cast<long long>(ref_.masked_takes),
              static_cast<long long>(takes_checked_), static_cast<long long>(lanes_taking_),
              static_cast<long long>(ready_cycles_), static_cast<long long>(status_checks_),
              static_cast<long long>(cnt_clears_), static_cast<long long>(en_changes_),
              static_cast<long long>(clr_pulses_));
  // a run that never reached the events it is meant to check fails
  const std::pair<const char*, bool> reached[] = {
      {"crossings", crossings_ >= 300},
      {"takes", takes_checked_ + 3 >= crossings_},
      {"lane error lists", lane_err_checks_ + 3 >= crossings_},
      {"locks", ref_.locks >= kLanes},
      {"drops", ref_.drops >= 1},
      {"error bits", err_bits_seen_ > 0},
      {"bad-phase marks", ref_.marks > 0},
      {"clears", ref_.err_clears > 0},
      {"ready", ready_cycles_ > 0},
  };
  for (const auto& [what, ok] : reached) {
    if (!ok) {
      std::printf("MISMATCH seed %llu: the run did not reach its %s\n", static_cast<unsigned long long>(seed_),
                  what);
      ++errors_;
    }
  }
  if (errors_) {
    std::printf("FAIL lnk seed %llu: %lld mismatches\n", static_cast<unsigned long long>(seed_),
                static_cast<long long>(errors_));
    return 1;
  }
  return 0;
}

int Bench::summary_clean() {
  std::printf("lnk seed %llu%s: %lld crossings, %lld cycles, %lld locks, %lld drops, %lld lane errors, "
              "%lld crossing-number fails, %lld of them on a shared number, %lld bad-phase marks, "
              "%lld lock checks, %lld row checks\n",
              static_cast<unsigned long long>(seed_), label_.c_str(), static_cast<long long>(crossings_),
              static_cast<long long>(t_), static_cast<long long>(ref_.locks), static_cast<long long>(ref_.drops),
              static_cast<long long>(ref_.errors), static_cast<long long>(ref_.xnum_fails),
              static_cast<long long>(ref_.twin_fails), static_cast<long long>(ref_.marks),
              static_cast<long long>(lock_checks_), static_cast<long long>(row_checks_));
  int64_t resyncs = static_cast<int64_t>(resyncs_.size());

  // a lane whose frames start in the first three cycles of a crossing meets
  // a shared number at least once
  int64_t shared = std::count_if(lane_.begin(), lane_.end(),
                                 [](const Lane& ln) { return ln.skew % kCycles <= kMaxSkew - kCycles; });
  int64_t segments = static_cast<int64_t>(segments_.size());
  const std::pair<const char*, bool> reached[] = {
      {"takes", takes_checked_ + 3 >= crossings_},
      {"lane error lists", lane_err_checks_ + 3 >= crossings_},
      {"locks of every lane after every marker", ref_.locks == kLanes * segments},
      {"drops", ref_.drops == resyncs},
      {"error-free frames", ref_.errors == 0},
      {"shared-number fails", ref_.twin_fails >= shared},
      {"lock checks", lock_checks_ == kLanes * segments},
      {"row checks", row_checks_ > 0},
  };
  for (const auto& [what, ok] : reached) {
    if (!ok) {
      std::printf("MISMATCH seed %llu%s: the run did not reach its %s\n", static_cast<unsigned long long>(seed_),
                  label_.c_str(), what);
      ++errors_;
    }
  }
  if (errors_) {
    for (const auto& [what, count] : tally_)
      std::printf("lnk seed %llu%s: %lld mismatches of %s\n", static_cast<unsigned long long>(seed_),
                  label_.c_str(), static_cast<long long>(count), what.c_str());
    std::printf("FAIL lnk seed %llu%s: %lld mismatches\n", static_cast<unsigned long long>(seed_), label_.c_str(),
                static_cast<long long>(errors_));
    return 1;
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int64_t crossings = 1500;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + 6, nullptr, 10);
  arg = Verilated::commandArgsPlusMatch("crossings=");
  if (arg && *arg) crossings = std::strtoll(arg + 11, nullptr, 10);
  Verilated::randReset(2);
  Verilated::randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  int rc = 0;
  for (Case kind : {Case::Random, Case::Twin, Case::Wrap}) rc |= Bench(seed, crossings, kind).run();
  if (rc == 0) std::printf("PASS lnk seed %llu\n", static_cast<unsigned long long>(seed));
  return rc;
}
