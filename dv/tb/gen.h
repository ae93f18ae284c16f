#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "lanes.h"

namespace tb {

constexpr int kRings = 20;
constexpr int kColumns = 64;
constexpr int kTracks = 80;
constexpr int kMuons = 16;

struct Track {
  bool valid = false;
  unsigned quality = 0, charge = 0, phi = 0, eta = 0, pt = 0;
};

struct Muon {
  bool valid = false;
  unsigned quality = 0, charge = 0, phi = 0, eta = 0, pt = 0;
};

// what the generator placed, for efficiency and truth checks
struct Truth {
  enum Kind { electron, photon, jet, muon } kind;
  int eta = 0, phi = 0;   // ring and column, jet row and super-tower column, muon quarter units
  unsigned et = 0;
};

struct Event {
  std::array<std::array<uint8_t, kColumns>, kRings> em{}, had{};
  std::array<Track, kTracks> tracks{};
  std::array<Muon, kMuons> muons{};
  std::vector<Truth> truth;

  Payload payload(int lane) const;
  bool empty() const;
};

unsigned decode(unsigned code);
// smallest code that decodes to at least et, 255 above the range
unsigned encode(unsigned et);

uint32_t track_word(const Track& track);
uint32_t muon_low(const Muon& muon);
uint32_t muon_high(const Muon& muon);

class Gen {
 public:
  explicit Gen(uint64_t seed) : rng_(seed) {}
  std::mt19937_64& rng() { return rng_; }
  unsigned uniform(unsigned lo, unsigned hi);  // inclusive
  bool chance(double p);

  void pileup(Event& event, double occupancy, unsigned max_code, unsigned min_code = 1);
  void random_codes(Event& event);
  // isolated shower, seed at (ring, col), EM sum about et
  void shower(Event& event, int ring, int col, unsigned et, bool electron);
  // deposit of et split over the four towers of super-tower (row, stcol)
  void supertower(Event& event, int row, int stcol, unsigned et);
  void jet(Event& event, int row, int stcol, unsigned et);
  // tracks in free slots, none within (deta, dphi) of any centre
  void stray_tracks(Event& event, int count, const std::vector<std::pair<int, int>>& keep_out,
                    unsigned deta, unsigned dphi);
  void muon(Event& event, int index, unsigned eta, unsigned phi, unsigned pt, unsigned quality);
  void random_muons(Event& event, int count);
  int free_track_slot(const Event& event);

 private:
  std::mt19937_64 rng_;
};

}  // namespace tb
