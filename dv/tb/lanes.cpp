#include "lanes.h"

#include <cstring>

namespace tb {

const char* lane_kind_name(LaneKind kind) {
  switch (kind) {
    case LaneKind::cal: return "cal";
    case LaneKind::track: return "track";
    default: return "muon";
  }
}

namespace {

uint16_t crc_bit(uint16_t crc, unsigned bit) {
  unsigned feedback = ((crc >> 15) & 1u) ^ (bit & 1u);
  crc = static_cast<uint16_t>(crc << 1);
  if (feedback) crc ^= 0x1021;
  return crc;
}

void put_side(Frame& frame, int index, unsigned value) {
  int word = index / 3;
  int bit = 32 + index % 3;
  frame[word] &= ~(1ull << bit);
  frame[word] |= static_cast<uint64_t>(value & 1u) << bit;
}

unsigned get_side(const Frame& frame, int index) {
  return static_cast<unsigned>((frame[index / 3] >> (32 + index % 3)) & 1u);
}

}  // namespace

uint16_t crc16_bytes(const uint8_t* data, size_t size) {
  uint16_t crc = 0xFFFF;
  for (size_t i = 0; i < size; ++i)
    for (int b = 7; b >= 0; --b) crc = crc_bit(crc, (data[i] >> b) & 1u);
  return crc;
}

uint16_t frame_crc(const Frame& frame) {
  Frame masked = frame;
  for (int i = 14; i < 30; ++i) put_side(masked, i, 0);
  uint16_t crc = 0xFFFF;
  for (int k = 0; k < kFrameWords; ++k)
    for (int b = 34; b >= 0; --b) crc = crc_bit(crc, static_cast<unsigned>(masked[k] >> b));
  return crc;
}

uint32_t side_bits(const Frame& frame) {
  uint32_t side = 0;
  for (int i = 0; i < 30; ++i) side |= get_side(frame, i) << i;
  return side;
}

Frame build_frame(const Payload& payload, uint16_t xnum, const FrameFault& fault) {
  Frame frame{};
  for (int k = 0; k < kFrameWords; ++k) frame[k] = payload[k];

  uint16_t number = static_cast<uint16_t>((fault.slip ? xnum + 1 : xnum) & 0xFFF);
  put_side(frame, 0, fault.no_start ? 0 : 1);
  for (int i = 0; i < 12; ++i) put_side(frame, 1 + i, (number >> i) & 1u);
  put_side(frame, 13, 0);

  uint16_t crc = frame_crc(frame);
  if (fault.crc) crc ^= 0x0100;
  for (int i = 0; i < 16; ++i) put_side(frame, 14 + i, (crc >> i) & 1u);

  // bit 32 of word k is a crossing-number or CRC bit, so a forced start
  // breaks the frame; it is meant for frames the receiver is not locked on
  if (fault.false_start > 0 && fault.false_start < kFrameWords)
    frame[fault.false_start] |= 1ull << 32;
  return frame;
}

FrameCheck check_frame(const Frame& frame) {
  FrameCheck check;
  uint32_t side = side_bits(frame);
  check.start = side & 1u;
  check.xnum = static_cast<uint16_t>((side >> 1) & 0xFFF);
  check.crc_ok = frame_crc(frame) == static_cast<uint16_t>(side >> 14);
  return check;
}

bool frame_self_test() {
  const char* text = "123456789";
  if (crc16_bytes(reinterpret_cast<const uint8_t*>(text), std::strlen(text)) != 0x29B1) return false;

  Payload payload{};
  for (int k = 0; k < kFrameWords; ++k) payload[k] = 0x9E3779B9u * (k + 1);
  Frame frame = build_frame(payload, 0xABC);
  FrameCheck good = check_frame(frame);
  if (!good.start || good.xnum != 0xABC || !good.crc_ok) return false;
  for (int k = 0; k < kFrameWords; ++k)
    if (static_cast<uint32_t>(frame[k]) != payload[k]) return false;

  FrameFault crc;
  crc.crc = true;
  if (check_frame(build_frame(payload, 5, crc)).crc_ok) return false;
  FrameFault slip;
  slip.slip = true;
  FrameCheck slipped = check_frame(build_frame(payload, 5, slip));
  if (slipped.xnum != 6 || !slipped.crc_ok) return false;
  FrameFault start;
  start.no_start = true;
  FrameCheck missing = check_frame(build_frame(payload, 5, start));
  if (missing.start || !missing.crc_ok) return false;
  return true;
}

}  // namespace tb
