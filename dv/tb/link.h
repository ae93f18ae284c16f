#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <utility>

#include "lanes.h"

namespace tb {

// the harness's own lane lock, masks and link readiness, from the words it drives
class LinkWatch {
 public:
  struct Start {
    uint64_t t = 0, index = 0;
    uint16_t xnum = 0;
    bool marker = false, resync = false;
  };

  void reset();

  // every sampled edge: begin_edge, crossing when one starts there, then lanes
  bool ready_now() const { return ready_; }
  void begin_edge(uint64_t e);
  void crossing(const Start& s);
  void lanes(uint64_t e, const std::array<uint64_t, kLanes>& word, const std::array<bool, kLanes>& valid);
  // word-0 read of a crossing: LANE_EN and error clears that have come into effect, and the lanes taking part
  std::array<bool, kLanes> taking_part(uint64_t e, uint64_t index);

  void lane_enable(uint64_t done, const std::array<bool, kLanes>& enabled);
  void error_clear(uint64_t done, int lane);

  bool locked(int lane) const { return lane_[lane].locked; }
  int skew(int lane) const { return lane_[lane].skew; }
  bool aligned() const { return aligned_; }

 private:
  struct Lane {
    bool locked = false;
    int skew = 0;
    uint64_t part_from = 0;
    uint64_t mask_from = ~0ull;
    uint64_t err_cycle = ~0ull;
    bool hunting = false;
    uint64_t cand = 0;
    bool lock_pend = false;
    uint64_t lock_at = 0;
    int lock_skew = 0;
    uint64_t lock_part = 0;
    uint16_t bad = 0;
  };
  const Start* started_at(uint64_t t) const;
  const Start* started_exactly(uint64_t t) const;
  const Start* started_index(uint64_t index) const;
  void drop();
  void evaluate(int l);
  void check(int l, uint64_t e);

  std::array<Lane, kLanes> lane_{};
  std::array<std::array<uint64_t, 32>, kLanes> word_{};
  std::array<std::array<bool, 32>, kLanes> valid_{};
  std::array<bool, kLanes> enabled_{};
  std::array<bool, kLanes> enabled_read_{};
  std::deque<std::pair<uint64_t, std::array<bool, kLanes>>> enable_pend_;
  std::deque<std::pair<uint64_t, int>> clear_pend_;
  std::deque<Start> starts_;
  std::deque<uint64_t> drops_;
  bool aligned_ = false;
  bool ready_ = false;
};

}  // namespace tb
