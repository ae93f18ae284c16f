#pragma once

#include <array>
#include <bitset>
#include <cstdint>
#include <vector>

#include "eul_model.h"
#include "gen.h"

namespace tb {

// track settings of one bank, reset values by default
struct TrackSettings {
  unsigned deta = 4, dphi = 4, qmin = 0, ratio_lo = 8, ratio_hi = 32;
  unsigned vtx_pt_max = 1023, vtx_qmin = 0, vtx_dz = 2;
  bool assoc_match = false, assoc_iso = false;
  unsigned iso_deta = 8, iso_dphi = 8, iso_qmin = 0, iso_frac = 16;

  // the four bank registers that hold them
  uint32_t window_word() const;
  uint32_t ratio_word() const;
  uint32_t vtx_word() const;
  uint32_t iso_word() const;
};

// harness copy of one configuration bank, kept from its own APB writes
struct BankCfg {
  uint32_t regs[0x200 / 4];
  std::array<uint32_t, 80> cal_mask{};
  std::array<uint32_t, 320> cal_pu{};
  std::array<uint32_t, 1024> gdl_cond{};
  std::array<uint32_t, 256> gdl_algo{};
  eul::calc::TauConfig tau;   // decoded from regs by decode()

  BankCfg();
  void decode();
  uint32_t reg(uint32_t offset) const { return regs[offset / 4]; }
  bool masked(int ring, int col) const;
  unsigned occ_thr() const;
  unsigned gain_em(int ring) const;
  unsigned gain_had(int ring) const;
  unsigned pu_em(int ring, int bin) const;
  unsigned pu_had(int ring, int bin) const;
  unsigned seed_thr() const;
  unsigned had_frac() const;
  unsigned iso_frac() const;
  unsigned jet_thr() const;
  unsigned density(int bin) const;
  unsigned rule_window(int rule) const;
  unsigned rule_count(int rule) const;
  TrackSettings trk() const;
};

struct Towers {
  int e[kRings][kColumns];
  int h[kRings][kColumns];
  int occ[kRings];
};

// columns whose calorimeter lane takes no part read as zero
Towers make_towers(const Event& event, const BankCfg& cfg, const std::array<bool, kCalLanes>& column_on);

struct EgObject {
  int ring, col;
  unsigned et;
  bool operator==(const EgObject& o) const { return ring == o.ring && col == o.col && et == o.et; }
};
struct JetObject {
  int eta, phi;
  unsigned et;
  bool operator==(const JetObject& o) const { return eta == o.eta && phi == o.phi && et == o.et; }
};
struct TauObject {
  int row, col;
  unsigned et;
  bool iso;
};

// every seed that passes the cuts, by exhaustive search over the grid
std::vector<EgObject> brute_egamma(const Towers& towers, const BankCfg& cfg);
// every local maximum at or above the jet threshold
std::vector<JetObject> brute_jets(const Towers& towers, const BankCfg& cfg);
// every tau seed with its ET and isolation flag
std::vector<TauObject> brute_taus(const Towers& towers, const BankCfg& cfg);

using Tracks = std::array<Track, kTracks>;

struct ZVertex {
  bool found = false;
  unsigned bin = 0;
};

struct EgTrackMatch {
  unsigned cat = 0;
  bool trk_iso = false;
  int best = -1;           // index of the best matched track
  unsigned iso_total = 0;  // T, before the best track is taken off
};

// tracks as the block reads them: a track lane that takes no part reads as invalid words
Tracks tracks_seen(const Event& event, const std::bitset<kLanes>& taking_part);
ZVertex find_vertex(const Tracks& tracks, const TrackSettings& cfg);
bool is_associated(const Track& track, const ZVertex& vertex, const TrackSettings& cfg);
// one entry of the sorted e/gamma list against the tracks of its crossing
EgTrackMatch match_tracks(bool valid, int ring, int col, unsigned et, const Tracks& tracks, const ZVertex& vertex,
                        const TrackSettings& cfg);

// sums in double precision for the tolerance check
struct ExactSums {
  double ex = 0, ey = 0;
  uint64_t et = 0;
};
ExactSums exact_sums(const Towers& towers);

}  // namespace tb
