#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

namespace lnkref {

constexpr int kLanes = 76;
constexpr int kCalLanes = 64;
constexpr int kTrkLane0 = 64;
constexpr int kMuoLane0 = 72;
constexpr int kFrameWords = 10;
constexpr int kCycles = 10;
constexpr int kMaxSkew = 12;
constexpr int kReadDelay = 14;
constexpr int kXnumMask = 0xFFF;
constexpr int kCntMax = 0xFFFF;

// a 35-bit lane word and its valid
struct Word {
  uint64_t data = 0;
  bool valid = false;
};

struct Tag {
  int xnum = 0;
  bool first = false;
  bool bank = false;
  bool trig_en = false;
};

// CRC-16-CCITT over the ten words with the crc side bits cleared
uint16_t frame_crc(const Word* words);
uint16_t crc_bytes(const uint8_t* bytes, int count);

// side bits S[29:0] of a frame and the words built from them
uint32_t frame_side(const Word* words);
void place_side(Word* words, uint32_t side);

// a frame with its start flag, crossing number and crc filled in
void seal_frame(Word* words, int xnum);

struct LaneStatus {
  int skew = 0;
  bool locked = false;
  bool masked = false;
  bool error = false;
  int err_cnt = 0;
  bool operator==(const LaneStatus& o) const {
    return locked == o.locked && masked == o.masked && error == o.error && err_cnt == o.err_cnt &&
           (!locked || skew == o.skew);
  }
  bool operator!=(const LaneStatus& o) const { return !(*this == o); }
};

// what a crossing reads out of the lane buffers
struct Take {
  int64_t crossing = -1;
  std::array<bool, kLanes> part{};
  std::array<int, kLanes> skew{};
};

class Link {
 public:
  Link();

  // one pin cycle, in the order: crossing start, word-0 read, lane words
  void step(int64_t t, const Word* pins, const bool* en, const bool* err_clr, bool cnt_clear);

  // a crossing that starts in the next step
  void start_crossing(const Tag& tag, bool resync);

  bool aligned() const { return aligned_; }
  bool ready() const;
  int64_t alignment_change() const { return align_change_; }
  LaneStatus status(int lane) const;
  bool locked(int lane) const { return lane_[lane].locked; }
  bool hunting(int lane) const { return !lane_[lane].locked && lane_[lane].cand_start >= 0; }
  int64_t crossings() const { return static_cast<int64_t>(tags_.size()); }
  int64_t crossing_start(int64_t n) const { return t0_ + kCycles * n; }
  const Tag& tag(int64_t n) const { return tags_[n]; }
  bool resync_at(int64_t n) const { return resyncs_[n]; }

  // lane whose events are printed, -1 for none
  int trace = -1;

  // takes and lane errors ready for checking, oldest first
  std::deque<Take> takes;
  std::deque<std::pair<int64_t, std::array<bool, kLanes>>> lane_errs;

  // event counts for the summary
  int64_t locks = 0, drops = 0, marks = 0, mark_resets = 0, xnum_fails = 0, twin_fails = 0;
  int64_t err_crc = 0, err_slip = 0, err_start = 0, err_valid = 0, errors = 0;
  int64_t err_clears = 0, masked_takes = 0;

 private:
  struct Lane {
    bool locked = false;
    int skew = 0;
    int64_t first_checked = 0;
    int64_t cand_start = -1;
    int64_t lock_at = -1;
    int lock_skew = 0;
    int64_t lock_first = 0;
    std::array<bool, kCycles> marked{};
    std::deque<std::pair<int64_t, int64_t>> errs;  // crossing, cycle
    bool pending_clear = false;
    int err_cnt = 0;
    std::array<Word, kFrameWords> hist{};
  };

  void drop_all();
  void check_frame(int l, int64_t t, int64_t n);
  void end_candidate(int l, int64_t t);

  std::vector<Tag> tags_;
  std::vector<bool> resyncs_;
  int64_t t0_ = -1;
  bool pending_start_ = false;
  bool aligned_ = false;
  int64_t align_change_ = -1000;
  bool cnt_clear_q_ = false;
  std::array<bool, kLanes> en_q_{};
  std::array<bool, kLanes> locked_q_{};
  bool aligned_q_ = false;
  std::array<bool, kLanes> en_{};
  std::array<Lane, kLanes> lane_{};
  std::map<int64_t, std::array<bool, kLanes>> errs_by_xing_;
  int64_t now_ = -1;
};

}  // namespace lnkref
