#pragma once

#include <cstdint>
#include <vector>

#include "env.h"

namespace tb {

// list codes of three bits, the top one in bit 52 (list A) or 53 (list B)
enum Object { egamma = 0, jet = 1, muon = 2, none = 3, tau = 4 };

// condition words
uint64_t cond_count(unsigned object, unsigned thr, unsigned eta_min, unsigned eta_max, unsigned select,
                    unsigned min_count);
uint64_t cond_sum(unsigned bit);

struct PairLeg {
  unsigned list = egamma;
  unsigned thr = 0;
  unsigned eta_min = 0, eta_max = 127;
  unsigned select = 0xFF;
};

struct PairWindows {
  bool deta = false, dphi = false, m2 = false;
  unsigned deta_min = 0, deta_max = 127;
  unsigned dphi_min = 0, dphi_max = 255;
  uint32_t m2_min = 0, m2_max = 0xFFFFFFFFu;
};

eul::calc::CondWord cond_pair(const PairLeg& a, const PairLeg& b, const PairWindows& w);

template <typename F>
uint32_t truth_table(F f) {
  uint32_t t = 0;
  for (unsigned i = 0; i < 32; ++i)
    if (f(i & 1, (i >> 1) & 1, (i >> 2) & 1, (i >> 3) & 1, (i >> 4) & 1)) t |= 1u << i;
  return t;
}

extern const uint32_t kFirstOnly;

void random_skews(Env& env, int lo, int hi);
// mixed traffic: pile-up, a few showers, jets, tracks and muons
void traffic(Env& env, Event& ev, double occupancy = 0.05);
void standard_thresholds(Env& env);
// up to count tau showers at least three super-towers apart, a third of them in
// rows 0 and 9 or at the seam, seeds from et_lo to et_hi; returns the number placed
int tau_showers(Env& env, Event& ev, int count, unsigned et_lo, unsigned et_hi, double isolated = 0.5);

// a random menu of count, sum and true conditions over the first conditions, algorithms with
// truth tables, vetoes and the given prescales; returns the mask written
struct RandomMenu {
  int conditions = 24;
  int algorithms = 32;
  std::vector<uint32_t> prescales;
  double masked = 0.2;
};
uint64_t random_menu(Env& env, const RandomMenu& menu);

}  // namespace tb
