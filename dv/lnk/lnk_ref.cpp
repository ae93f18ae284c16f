#include "lnk_ref.h"

#include <algorithm>
#include <cstdio>

namespace lnkref {

namespace {

constexpr int kSideLsb = 32;
constexpr int kCrcLsb = 14;
constexpr int kXnumLsb = 1;

bool start_bit(const Word& w) { return (w.data >> kSideLsb) & 1u; }

}  // namespace

uint16_t crc_bytes(const uint8_t* bytes, int count) {
  uint16_t crc = 0xFFFF;
  for (int i = 0; i < count; ++i) {
    for (int b = 7; b >= 0; --b) {
      bool feedback = ((crc >> 15) & 1u) ^ ((bytes[i] >> b) & 1u);
      crc = static_cast<uint16_t>(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
  }
  return crc;
}

uint32_t frame_side(const Word* words) {
  uint32_t side = 0;
  for (int k = 0; k < kFrameWords; ++k)
    side |= static_cast<uint32_t>((words[k].data >> kSideLsb) & 7u) << (3 * k);
  return side;
}

void place_side(Word* words, uint32_t side) {
  for (int k = 0; k < kFrameWords; ++k) {
    words[k].data &= 0xFFFFFFFFull;
    words[k].data |= static_cast<uint64_t>((side >> (3 * k)) & 7u) << kSideLsb;
  }
}

uint16_t frame_crc(const Word* words) {
  std::array<Word, kFrameWords> clean;
  std::copy(words, words + kFrameWords, clean.begin());
  place_side(clean.data(), frame_side(words) & ((1u << kCrcLsb) - 1));
  uint16_t crc = 0xFFFF;
  for (int k = 0; k < kFrameWords; ++k) {
    for (int b = 34; b >= 0; --b) {
      bool feedback = ((crc >> 15) & 1u) ^ ((clean[k].data >> b) & 1u);
      crc = static_cast<uint16_t>(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
  }
  return crc;
}

void seal_frame(Word* words, int xnum) {
  uint32_t side = 1u | (static_cast<uint32_t>(xnum & kXnumMask) << kXnumLsb);
  place_side(words, side);
  side |= static_cast<uint32_t>(frame_crc(words)) << kCrcLsb;
  place_side(words, side);
}

Link::Link() = default;

void Link::start_crossing(const Tag& tag, bool resync) {
  tags_.push_back(tag);
  resyncs_.push_back(resync);
  pending_start_ = true;
}

// readiness sampled in a cycle shows the locks and alignment of the cycle
// before and the enables of its own cycle
bool Link::ready() const {
  if (!aligned_q_) return false;
  for (int l = 0; l < kLanes; ++l)
    if (en_[l] && !locked_q_[l]) return false;
  return true;
}

LaneStatus Link::status(int l) const {
  const Lane& ln = lane_[l];
  LaneStatus s;
  s.locked = ln.locked;
  s.skew = ln.locked ? ln.skew : 0;
  s.masked = !ln.errs.empty();
  s.error = !ln.errs.empty();
  s.err_cnt = ln.err_cnt;
  return s;
}

void Link::drop_all() {
  for (Lane& ln : lane_) {
    ln.locked = false;
    ln.cand_start = -1;
    ln.lock_at = -1;
    ln.marked.fill(false);
    ln.errs.clear();
  }
  ++drops;
}

void Link::check_frame(int l, int64_t t, int64_t n) {
  Lane& ln = lane_[l];
  const Word* w = ln.hist.data();
  bool start = start_bit(w[0]);
  bool valid = std::all_of(ln.hist.begin(), ln.hist.end(), [](const Word& x) { return x.valid; });
  uint32_t side = frame_side(w);
  bool slip = static_cast<int>((side >> kXnumLsb) & kXnumMask) != tags_[n].xnum;
  bool crc = (side >> kCrcLsb) != frame_crc(w);
  if (start && valid && !slip && !crc) return;
  err_start += !start;
  err_valid += !valid;
  err_slip += slip;
  err_crc += crc;
  ++errors;
  ln.errs.emplace_back(n, t);
  if (l == trace)
    std::printf("  ref %lld lane %d frame error crossing %lld start %d valid %d slip %d crc %d\n",
                static_cast<long long>(t), l, static_cast<long long>(n), start, valid, slip, crc);
  ln.err_cnt = std::min(ln.err_cnt + 1, kCntMax);
  errs_by_xing_[n][l] = true;
}

void Link::end_candidate(int l, int64_t t) {
  Lane& ln = lane_[l];
  const Word* w = ln.hist.data();
  int64_t c = (ln.cand_start - t0_) / kCycles;
  int phase = static_cast<int>((ln.cand_start - t0_) % kCycles);
  ln.cand_start = -1;
  bool valid = std::all_of(ln.hist.begin(), ln.hist.end(), [](const Word& x) { return x.valid; });
  uint32_t side = frame_side(w);
  int x = static_cast<int>((side >> kXnumLsb) & kXnumMask);
  bool crc = (side >> kCrcLsb) == frame_crc(w);
  int number = tags_[c].xnum;
  bool window = phase + kCycles <= kMaxSkew;

  // a marker crossing after one numbered 0 shares its number, and a frame
  // early in it can belong to either crossing
  bool twin = c > 0 && tags_[c - 1].xnum == number && x == number && window;
  int skew = -1;
  int64_t lock_xing = 0;
  if (x == number && !twin) {
    skew = phase;
    lock_xing = c;
  } else if (x == ((number - 1) & kXnumMask) && window) {
    skew = phase + kCycles;
    lock_xing = c - 1;
  }
  if (valid && crc && skew >= 0) {
    ln.lock_at = t + 2;
    ln.lock_skew = skew;
    ln.lock_first = lock_xing + 1;
    if (l == trace)
      std::printf("  ref %lld lane %d candidate from %lld passes, skew %d\n", static_cast<long long>(t), l,
                  static_cast<long long>(t - 9), skew);
    return;
  }
  if (valid && crc) {
    ++xnum_fails;
    twin_fails += twin;
    if (l == trace)
      std::printf("  ref %lld lane %d candidate from %lld fails on crossing number %d%s\n",
                  static_cast<long long>(t), l, static_cast<long long>(t - 9), x, twin ? ", shared" : "");
    return;
  }
  ln.marked[phase] = true;
  ++marks;
  if (std::all_of(ln.marked.begin(), ln.marked.end(), [](bool b) { return b; })) {
    ln.marked.fill(false);
    ++mark_resets;
  }
}

void Link::step(int64_t t, const Word* pins, const bool* en, const bool* err_clr, bool cnt_clear) {
  now_ = t;
  aligned_q_ = aligned_;
  for (int l = 0; l < kLanes; ++l) locked_q_[l] = lane_[l].locked;

  // count clear of the cycle before
  if (cnt_clear_q_)
    for (Lane& ln : lane_) ln.err_cnt = 0;

  // crossing start
  if (pending_start_) {
    pending_start_ = false;
    if (t0_ < 0) t0_ = t;
    int64_t n = static_cast<int64_t>(tags_.size()) - 1;
    if (tags_[n].first) {
      if (!aligned_) align_change_ = t;
      aligned_ = true;
      for (Lane& ln : lane_) ln.marked.fill(false);
    }
  }

  // locks due
  for (Lane& ln : lane_) {
    if (ln.lock_at == t) {
      ln.lock_at = -1;
      ln.locked = true;
      ln.skew = ln.lock_skew;
      ln.first_checked = ln.lock_first;
      ln.marked.fill(false);
      ++locks;
    }
  }

  // word-0 read
  bool reading = t0_ >= 0 && t >= t0_ + kReadDelay && (t - t0_ - kReadDelay) % kCycles == 0;
  if (reading) {
    int64_t m = (t - t0_ - kReadDelay) / kCycles;
    if (resyncs_[m]) {
      if (trace >= 0) std::printf("  ref %lld drop\n", static_cast<long long>(t));
      drop_all();
      if (aligned_) align_change_ = t;
      aligned_ = false;
    }
  }

  // lane words
  for (int l = 0; l < kLanes; ++l) {
    Lane& ln = lane_[l];
    std::rotate(ln.hist.begin(), ln.hist.begin() + 1, ln.hist.end());
    ln.hist[kFrameWords - 1] = pins[l];
    if (t0_ < 0) continue;
    if (ln.locked) {
      int64_t start = t - ln.skew - (kFrameWords - 1) - t0_;
      if (start >= 0 && start % kCycles == 0 && start / kCycles >= ln.first_checked)
        check_frame(l, t, start / kCycles);
    } else if (ln.cand_start >= 0) {
      if (t == ln.cand_start + kFrameWords - 1) end_candidate(l, t);
    } else if (ln.lock_at < 0 && aligned_ && pins[l].valid && start_bit(pins[l])) {
      if (!ln.marked[(t - t0_) % kCycles]) ln.cand_start = t;
    }
  }

  // clears due and the take of the crossing read; a clear that meets a frame
  // error in its cycle is lost, and the error of the crossing being read
  // does not mask it
  if (reading) {
    int64_t m = (t - t0_ - kReadDelay) / kCycles;
    for (Lane& ln : lane_) {
      if (!ln.pending_clear) continue;
      ln.pending_clear = false;
      if (!ln.errs.empty() && ln.errs.back().second == t) continue;
      size_t before = ln.errs.size();
      while (!ln.errs.empty() && ln.errs.front().second <= t) ln.errs.pop_front();
      if (&ln == &lane_[trace > 0 ? trace : 0] && trace >= 0)
        std::printf("  ref %lld lane %d clear applied, %zu errors left\n", static_cast<long long>(t), trace,
                    ln.errs.size());
      err_clears += before != ln.errs.size();
    }
    Take take;
    take.crossing = m;
    for (int l = 0; l < kLanes; ++l) {
      const Lane& ln = lane_[l];
      bool masked = !ln.errs.empty() && ln.errs.front().first < m;
      bool usable = ln.locked && ln.first_checked <= m;
      take.part[l] = en_q_[l] && usable && !masked;
      take.skew[l] = ln.skew;
      masked_takes += en_q_[l] && usable && masked;
      if (l == trace)
        std::printf("  ref %lld lane %d read crossing %lld en %d locked %d first %lld masked %d\n",
                    static_cast<long long>(t), l, static_cast<long long>(m), en_q_[l], ln.locked,
                    static_cast<long long>(ln.first_checked), masked);
    }
    takes.push_back(take);
  }

  for (int l = 0; l < kLanes; ++l) lane_[l].pending_clear |= err_clr[l];

  // lane errors of a crossing whose frames have all ended
  int64_t done = t - t0_ - (kMaxSkew + kFrameWords - 1);
  if (t0_ >= 0 && done >= 0 && done % kCycles == 0) {
    int64_t n = done / kCycles;
    std::array<bool, kLanes> bits{};
    auto it = errs_by_xing_.find(n);
    if (it != errs_by_xing_.end()) {
      bits = it->second;
      errs_by_xing_.erase(it);
    }
    lane_errs.emplace_back(n, bits);
  }

  std::copy(en, en + kLanes, en_.begin());
  std::copy(en, en + kLanes, en_q_.begin());
  cnt_clear_q_ = cnt_clear;
}

}  // namespace lnkref
