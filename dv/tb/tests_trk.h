#pragma once

#include <array>
#include <cstdint>

#include "env.h"

namespace tb {

using Tracks = std::array<Track, kTracks>;

// track settings of one bank, reset values unless changed
struct TrkSet {
  unsigned deta = 4, dphi = 4, qmin = 0;
  unsigned ratio_lo = 8, ratio_hi = 32;
  unsigned vtx_pt_max = 1023, vtx_qmin = 0, vtx_dz = 2;
  bool assoc_match = false, assoc_iso = false;
  unsigned iso_deta = 8, iso_dphi = 8, iso_qmin = 0, iso_frac = 16;

  uint32_t window_word() const;
  uint32_t ratio_word() const;
  uint32_t vtx_word() const;
  uint32_t iso_word() const;
};

struct ZVertex {
  bool found = false;
  unsigned bin = 0;
};

struct ClusterMatch {
  int best = -1;   // track index, -1 with no track in the window
  unsigned cat = 0;
  unsigned total = 0;   // T
  unsigned rest = 0;    // S
  bool iso = false;
};

unsigned phi_gap(unsigned a, unsigned b);
ZVertex primary_vertex(const Tracks& tracks, const TrkSet& cfg);
bool associated(const Track& track, const ZVertex& vertex, const TrkSet& cfg);
bool in_match_window(const Track& track, int ring, int col, const ZVertex& vertex, const TrkSet& cfg);
bool in_isolation_set(const Track& track, int ring, int col, const ZVertex& vertex, const TrkSet& cfg);
ClusterMatch match_cluster(int ring, int col, unsigned et, const Tracks& tracks, const ZVertex& vertex,
                         const TrkSet& cfg);

// the four track registers, in the shadow bank
void write_trk(Env& env, const TrkSet& cfg);

void test_trk_vertex(Env& env);
void test_trk_assoc(Env& env);
void test_trk_iso(Env& env);
void test_trk_swap(Env& env);

}  // namespace tb
