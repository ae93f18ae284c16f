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
constexpr int kStRows = 10;
constexpr int kStColumns = 32;

unsigned decode(unsigned code);
// smallest code that decodes to at least et, 255 above the range
unsigned encode(unsigned et);

// z0 is the signed bin centre in cm (-16 to 15); pT travels as an 8-bit code
struct Track {
  bool valid = false;
  unsigned quality = 0, charge = 0, phi = 0, eta = 0;
  int z0 = 0;
  unsigned pt_code = 0;

  unsigned pt() const { return decode(pt_code); }
  unsigned bin() const { return unsigned(z0 + 16) & 31u; }
};

struct Muon {
  bool valid = false;
  unsigned quality = 0, charge = 0, phi = 0, eta = 0, pt = 0;
};

// what the generator placed, for efficiency and truth checks
struct Truth {
  enum Kind { electron, photon, jet, muon, tau } kind;
  int eta = 0, phi = 0;   // ring and column, jet and tau row and super-tower column, muon quarter units
  unsigned et = 0;        // taus: T
  // taus, filled from the final grid by settle_taus
  unsigned seed_et = 0, iso_energy = 0;
  bool local_max = false;

  bool tau_seed(unsigned seed_thr) const { return local_max && seed_et > seed_thr; }
  bool isolated(unsigned iso_frac) const { return 64 * iso_energy <= iso_frac * et; }
};

struct Event {
  std::array<std::array<uint8_t, kColumns>, kRings> em{}, had{};
  std::array<Track, kTracks> tracks{};
  std::array<Muon, kMuons> muons{};
  std::vector<Truth> truth;

  Payload payload(int lane) const;
  bool empty() const;
};

using SuperTowers = std::array<std::array<unsigned, kStColumns>, kStRows>;

// super-towers of the generated codes, which are the block's only at unity
// gain with no masks, no pile-up subtraction and every calorimeter lane taking part
SuperTowers super_towers(const Event& event);
unsigned st_at(const SuperTowers& st, int row, int col);   // 0 off the grid, columns modulo 32
bool tau_local_max(const SuperTowers& st, int row, int col);
unsigned tau_et(const SuperTowers& st, int row, int col);
unsigned tau_iso_energy(const SuperTowers& st, int row, int col);
// fills T, I, the seed super-tower and the local-maximum test of every tau in the truth
void settle_taus(Event& event);
// taus of the truth that seed at this threshold, in row and slot order
std::vector<Truth> tau_truth(const Event& event, unsigned seed_thr);
// every tau seed of the grid, by exhaustive search, in row and slot order
std::vector<Truth> find_taus(const Event& event, unsigned seed_thr);
// the sorted list from the same taus: stable by descending T, eight at most
std::vector<Truth> sorted_taus(const std::vector<Truth>& rows);

// a narrow hadronic shower around seed super-tower (row, col), three quarters in HAD
struct TauShower {
  int row = 0, col = 0;
  unsigned et = 0;
  int partner = -1;          // edge neighbour with the second core super-tower: 0 up, 1 left, 2 right, 3 down
  unsigned partner_et = 0;
  unsigned ring = 0;         // bit k: neighbour k of the 3x3 in row-major order (0 to 7) holds ring_et
  unsigned ring_et = 0;
};

uint32_t track_word(const Track& track);
uint32_t muon_low(const Muon& muon);
uint32_t muon_high(const Muon& muon);

// primary vertex, pile-up vertices and pile-up tracks near shower centres
struct VertexPlan {
  bool primary = true;
  int primary_tracks = 10;     // at most, at least 2
  unsigned primary_mean = 40;  // mean pT above 2 of the falling spectrum
  int pileup_vertices = 3;
  int pileup_tracks = 4;       // at most, per pile-up vertex
  unsigned pileup_mean = 6;
  int window_tracks = 2;       // at most, per shower centre
  unsigned window_reach = 10;  // quarter units either side of the centre
};

constexpr int kAnyZ0 = 99;

class Gen {
 public:
  explicit Gen(uint64_t seed) : rng_(seed) {}
  std::mt19937_64& rng() { return rng_; }
  unsigned uniform(unsigned lo, unsigned hi);  // inclusive
  bool chance(double p);
  int random_z0();   // -16 to 15
  // falling spectrum from lo, capped at hi
  unsigned spectrum(unsigned lo, unsigned mean, unsigned hi);

  void pileup(Event& event, double occupancy, unsigned max_code, unsigned min_code = 1);
  void random_codes(Event& event);
  // isolated shower, seed at (ring, col), EM sum about et; an electron's track at z0, or anywhere for kAnyZ0
  void shower(Event& event, int ring, int col, unsigned et, bool electron, int z0 = kAnyZ0);
  // deposit of et split over the four towers of super-tower (row, stcol)
  void supertower(Event& event, int row, int stcol, unsigned et);
  void jet(Event& event, int row, int stcol, unsigned et);
  // super-tower (row, stcol) set to et, EM and HAD codes of its four towers overwritten; exact up to 504
  void st_deposit(Event& event, int row, int stcol, unsigned et, unsigned had_percent = 75);
  void tau(Event& event, const TauShower& shower);
  // a partner half the time and, unless isolated, ring deposits on a random part of the 3x3
  TauShower random_tau(int row, int col, unsigned et, bool isolated);
  void mark_tau(Event& event, int row, int stcol);
  // tracks in free slots, none within (deta, dphi) of any centre
  void stray_tracks(Event& event, int count, const std::vector<std::pair<int, int>>& keep_out,
                    unsigned deta, unsigned dphi);
  // tracks of a primary vertex and of pile-up vertices, and pile-up tracks around the shower
  // centres (ring, column); returns the z0 of the primary vertex
  int vertices(Event& event, const std::vector<std::pair<int, int>>& centres, const VertexPlan& plan);
  void muon(Event& event, int index, unsigned eta, unsigned phi, unsigned pt, unsigned quality);
  void random_muons(Event& event, int count);
  int free_track_slot(const Event& event);

 private:
  std::mt19937_64 rng_;
};

}  // namespace tb
