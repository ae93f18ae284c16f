#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>

#include "lanes.h"

namespace tb {

struct DutIn {
  bool rst_n = false;
  bool strobe = false, orbit = false, resync = false, daq_busy = false;
  std::array<uint64_t, kLanes> lane_word{};
  std::array<bool, kLanes> lane_valid{};
  bool tready = false;
  bool psel = false, penable = false, pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
};

// outputs as a receiver samples them at the next edge
struct DutOut {
  bool l1a_valid = false, l1a_accept = false;
  uint16_t l1a_xnum = 0;
  uint64_t l1a_algo = 0;
  bool tvalid = false, tlast = false;
  uint64_t tdata = 0;
  uint32_t prdata = 0;
  bool pready = false, pslverr = false;
};

class Dut {
 public:
  virtual ~Dut() = default;
  virtual void edge(const DutIn& in) = 0;
  virtual const DutOut& out() const = 0;
  virtual const char* kind() const = 0;
  // assertion failures inside the design so far
  virtual int assertion_failures() const { return 0; }
  // condition table layout of a model in place of the design
  virtual void finish() {}
};

std::unique_ptr<Dut> make_dut(int argc, char** argv);

}  // namespace tb
