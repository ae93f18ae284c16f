#include "link.h"

namespace tb {

void LinkWatch::reset() {
  lane_.fill(Lane{});
  enabled_.fill(true);
  enabled_read_.fill(true);
  enable_pend_.clear();
  clear_pend_.clear();
  starts_.clear();
  drops_.clear();
  aligned_ = ready_ = false;
}

const LinkWatch::Start* LinkWatch::started_at(uint64_t t) const {
  for (auto it = starts_.rbegin(); it != starts_.rend(); ++it)
    if (it->t <= t) return &*it;
  return nullptr;
}

const LinkWatch::Start* LinkWatch::started_exactly(uint64_t t) const {
  for (auto it = starts_.rbegin(); it != starts_.rend(); ++it)
    if (it->t == t) return &*it;
  return nullptr;
}

const LinkWatch::Start* LinkWatch::started_index(uint64_t index) const {
  for (auto it = starts_.rbegin(); it != starts_.rend(); ++it)
    if (it->index == index) return &*it;
  return nullptr;
}

void LinkWatch::drop() {
  aligned_ = false;
  for (auto& s : lane_) {
    s.locked = false;
    s.mask_from = ~0ull;
    s.hunting = false;
    s.lock_pend = false;
    s.bad = 0;
  }
}

// readiness in cycle e comes from the state of cycle e - 1, then the resync's lock drop of this cycle
void LinkWatch::begin_edge(uint64_t e) {
  bool ready = aligned_;
  for (int l = 0; l < kLanes && ready; ++l)
    if (enabled_[l] && !lane_[l].locked) ready = false;
  ready_ = ready;
  while (!drops_.empty() && drops_.front() <= e) {
    drops_.pop_front();
    drop();
  }
}

void LinkWatch::crossing(const Start& s) {
  starts_.push_back(s);
  while (starts_.size() > 8) starts_.pop_front();
  if (s.resync) drops_.push_back(s.t + 14);
  if (s.marker) {
    aligned_ = true;
    for (auto& lane : lane_) lane.bad = 0;
  }
}

void LinkWatch::lanes(uint64_t e, const std::array<uint64_t, kLanes>& word, const std::array<bool, kLanes>& valid) {
  for (int l = 0; l < kLanes; ++l) {
    word_[l][e % 32] = word[l] & kWordMask;
    valid_[l][e % 32] = valid[l];
    Lane& s = lane_[l];
    if (s.locked) {
      check(l, e);
      continue;
    }
    if (s.lock_pend && e == s.lock_at) {
      s.locked = true;
      s.skew = s.lock_skew;
      s.part_from = s.lock_part;
      s.lock_pend = false;
      s.hunting = false;
      s.bad = 0;
      continue;
    }
    if (s.hunting) {
      if (e == s.cand + 9) evaluate(l);
      continue;
    }
    const Start* now = started_at(e);
    if (!aligned_ || !now) continue;
    int phase = static_cast<int>(e - now->t);
    if (valid[l] && ((word[l] >> 32) & 1u) && !((s.bad >> phase) & 1u)) {
      s.hunting = true;
      s.cand = e;
    }
  }
}

void LinkWatch::evaluate(int l) {
  Lane& s = lane_[l];
  s.hunting = false;
  Frame f{};
  bool all_valid = true;
  for (int k = 0; k < kFrameWords; ++k) {
    f[k] = word_[l][(s.cand + k) % 32];
    all_valid = all_valid && valid_[l][(s.cand + k) % 32];
  }
  FrameCheck fc = check_frame(f);
  const Start* c = started_at(s.cand);
  if (!c) return;
  int phase = static_cast<int>(s.cand - c->t);
  if (!all_valid || !fc.crc_ok) {
    s.bad = static_cast<uint16_t>(s.bad | (1u << phase));
    if (s.bad == 0x3FF) s.bad = 0;
    return;
  }
  // the number of two crossings in a row fits either of them at phases 0 to 2
  const Start* before = c->index > 0 ? started_index(c->index - 1) : nullptr;
  if (before && before->xnum == c->xnum && fc.xnum == c->xnum && phase <= 2) return;
  if (fc.xnum == c->xnum) {
    s.lock_skew = phase;
    s.lock_part = c->index + 1;
  } else if (fc.xnum == ((c->xnum + 4095) & 0xFFF) && phase + 10 <= 12) {
    s.lock_skew = phase + 10;
    s.lock_part = c->index;
  } else {
    return;
  }
  s.lock_pend = true;
  s.lock_at = s.cand + 11;
}

void LinkWatch::check(int l, uint64_t e) {
  Lane& s = lane_[l];
  if (e < static_cast<uint64_t>(s.skew) + 9) return;
  const Start* c = started_exactly(e - s.skew - 9);
  if (!c || c->index < s.part_from) return;
  Frame f{};
  bool all_valid = true;
  uint64_t t0 = c->t + s.skew;
  for (int k = 0; k < kFrameWords; ++k) {
    f[k] = word_[l][(t0 + k) % 32];
    all_valid = all_valid && valid_[l][(t0 + k) % 32];
  }
  FrameCheck fc = check_frame(f);
  if (fc.start && all_valid && fc.crc_ok && fc.xnum == c->xnum) return;
  if (c->index + 1 < s.mask_from) s.mask_from = c->index + 1;
  s.err_cycle = e;
}

std::array<bool, kLanes> LinkWatch::taking_part(uint64_t e, uint64_t index) {
  while (!enable_pend_.empty() && enable_pend_.front().first <= e) {
    enabled_read_ = enable_pend_.front().second;
    enable_pend_.pop_front();
  }
  // an error taken in this very cycle wins over a clear
  while (!clear_pend_.empty() && clear_pend_.front().first <= e) {
    Lane& s = lane_[clear_pend_.front().second];
    if (s.err_cycle != e) s.mask_from = ~0ull;
    clear_pend_.pop_front();
  }
  std::array<bool, kLanes> on{};
  for (int l = 0; l < kLanes; ++l) {
    const Lane& s = lane_[l];
    on[l] = enabled_read_[l] && s.locked && s.part_from <= index && s.mask_from > index;
  }
  return on;
}

void LinkWatch::lane_enable(uint64_t done, const std::array<bool, kLanes>& enabled) {
  enabled_ = enabled;
  enable_pend_.push_back({done + 2, enabled});
}

void LinkWatch::error_clear(uint64_t done, int lane) { clear_pend_.push_back({done + 2, lane}); }

}  // namespace tb
