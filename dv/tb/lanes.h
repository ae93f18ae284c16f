#pragma once

#include <array>
#include <cstddef>
#include <cstdint>

namespace tb {

constexpr int kLanes = 76;
constexpr int kCalLanes = 64;
constexpr int kFirstTrackLane = 64;
constexpr int kFirstMuonLane = 72;
constexpr int kFrameWords = 10;
constexpr uint64_t kWordMask = (1ull << 35) - 1;

enum class LaneKind { cal, track, muon };

inline LaneKind lane_kind(int lane) {
  if (lane < kFirstTrackLane) return LaneKind::cal;
  if (lane < kFirstMuonLane) return LaneKind::track;
  return LaneKind::muon;
}
const char* lane_kind_name(LaneKind kind);

using Payload = std::array<uint32_t, kFrameWords>;
using Frame = std::array<uint64_t, kFrameWords>;

// deliberate faults of one frame
struct FrameFault {
  bool crc = false;          // flip one CRC bit
  bool slip = false;         // crossing number off by one
  bool no_start = false;     // S[0] clear, CRC made to match
  int valid_drop = -1;       // word sent with valid low
  int false_start = -1;      // word k (1..9) with bit 32 forced high
  bool any() const { return crc || slip || no_start || valid_drop >= 0 || false_start >= 0; }
};

uint16_t crc16_bytes(const uint8_t* data, size_t size);
uint16_t frame_crc(const Frame& frame);
uint32_t side_bits(const Frame& frame);
Frame build_frame(const Payload& payload, uint16_t xnum, const FrameFault& fault = {});

// independent frame check, the receiver's view of one frame
struct FrameCheck {
  bool start = false;
  uint16_t xnum = 0;
  bool crc_ok = false;
};
FrameCheck check_frame(const Frame& frame);

bool frame_self_test();

}  // namespace tb
