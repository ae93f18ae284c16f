#include "gen.h"

#include <algorithm>
#include <cmath>

namespace tb {

unsigned decode(unsigned code) {
  code &= 0xFF;
  if (code < 64) return code;
  if (code < 128) return 2 * code - 64;
  if (code < 192) return 4 * code - 320;
  return 8 * code - 1088;
}

unsigned encode(unsigned et) {
  for (unsigned code = 0; code < 256; ++code)
    if (decode(code) >= et) return code;
  return 255;
}

uint32_t track_word(const Track& t) {
  if (!t.valid) return 0;
  return (1u << 31) | ((t.quality & 3u) << 29) | ((t.charge & 1u) << 28) | ((t.phi & 0xFFu) << 20) |
         ((t.eta & 0x7Fu) << 13) | ((unsigned(t.z0) & 0x1Fu) << 8) | (t.pt_code & 0xFFu);
}

uint32_t muon_low(const Muon& m) {
  if (!m.valid) return 0;
  return (1u << 31) | ((m.quality & 0xFu) << 27) | ((m.charge & 1u) << 26) | ((m.phi & 0xFFu) << 18) |
         ((m.eta & 0x7Fu) << 11);
}

uint32_t muon_high(const Muon& m) { return m.valid ? (m.pt & 0x1FFu) : 0; }

Payload Event::payload(int lane) const {
  Payload words{};
  switch (lane_kind(lane)) {
    case LaneKind::cal:
      for (int k = 0; k < kFrameWords; ++k)
        words[k] = em[2 * k][lane] | (had[2 * k][lane] << 8) | (em[2 * k + 1][lane] << 16) |
                   (static_cast<uint32_t>(had[2 * k + 1][lane]) << 24);
      break;
    case LaneKind::track:
      for (int k = 0; k < kFrameWords; ++k) words[k] = track_word(tracks[(lane - kFirstTrackLane) * 10 + k]);
      break;
    case LaneKind::muon:
      for (int j = 0; j < 4; ++j) {
        const Muon& m = muons[(lane - kFirstMuonLane) * 4 + j];
        words[2 * j] = muon_low(m);
        words[2 * j + 1] = muon_high(m);
      }
      break;
  }
  return words;
}

bool Event::empty() const {
  for (int r = 0; r < kRings; ++r)
    for (int c = 0; c < kColumns; ++c)
      if (em[r][c] || had[r][c]) return false;
  for (const Track& t : tracks)
    if (t.valid) return false;
  for (const Muon& m : muons)
    if (m.valid) return false;
  return true;
}

SuperTowers super_towers(const Event& event) {
  SuperTowers st{};
  for (int r = 0; r < kRings; ++r)
    for (int c = 0; c < kColumns; ++c) st[r / 2][c / 2] += decode(event.em[r][c]) + decode(event.had[r][c]);
  return st;
}

unsigned st_at(const SuperTowers& st, int row, int col) {
  if (row < 0 || row >= kStRows) return 0;
  return st[row][(col % kStColumns + kStColumns) % kStColumns];
}

bool tau_local_max(const SuperTowers& st, int row, int col) {
  unsigned v = st_at(st, row, col);
  const int earlier[4][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1}};
  const int later[4][2] = {{0, 1}, {1, -1}, {1, 0}, {1, 1}};
  for (auto& d : earlier)
    if (!(v > st_at(st, row + d[0], col + d[1]))) return false;
  for (auto& d : later)
    if (!(v >= st_at(st, row + d[0], col + d[1]))) return false;
  return true;
}

unsigned tau_et(const SuperTowers& st, int row, int col) {
  unsigned edge = std::max({st_at(st, row - 1, col), st_at(st, row, col - 1), st_at(st, row, col + 1),
                            st_at(st, row + 1, col)});
  return st_at(st, row, col) + edge;
}

unsigned tau_iso_energy(const SuperTowers& st, int row, int col) {
  unsigned sum = 0;
  for (int dr = -1; dr <= 1; ++dr)
    for (int dc = -1; dc <= 1; ++dc) sum += st_at(st, row + dr, col + dc);
  return sum - tau_et(st, row, col);
}

void settle_taus(Event& event) {
  SuperTowers st = super_towers(event);
  for (Truth& t : event.truth) {
    if (t.kind != Truth::tau) continue;
    t.seed_et = st_at(st, t.eta, t.phi);
    t.local_max = tau_local_max(st, t.eta, t.phi);
    t.et = tau_et(st, t.eta, t.phi);
    t.iso_energy = tau_iso_energy(st, t.eta, t.phi);
  }
}

std::vector<Truth> tau_truth(const Event& event, unsigned seed_thr) {
  std::vector<Truth> taus;
  for (const Truth& t : event.truth) {
    if (t.kind != Truth::tau || !t.tau_seed(seed_thr)) continue;
    bool seen = false;
    for (const Truth& u : taus) seen |= u.eta == t.eta && u.phi == t.phi;
    if (!seen) taus.push_back(t);
  }
  std::sort(taus.begin(), taus.end(),
            [](const Truth& a, const Truth& b) { return a.eta != b.eta ? a.eta < b.eta : a.phi < b.phi; });
  return taus;
}

std::vector<Truth> find_taus(const Event& event, unsigned seed_thr) {
  SuperTowers st = super_towers(event);
  std::vector<Truth> taus;
  for (int row = 0; row < kStRows; ++row)
    for (int col = 0; col < kStColumns; ++col) {
      if (st[row][col] <= seed_thr || !tau_local_max(st, row, col)) continue;
      Truth t{Truth::tau, row, col, tau_et(st, row, col)};
      t.seed_et = st[row][col];
      t.iso_energy = tau_iso_energy(st, row, col);
      t.local_max = true;
      taus.push_back(t);
    }
  return taus;
}

std::vector<Truth> sorted_taus(const std::vector<Truth>& rows) {
  std::vector<Truth> list = rows;
  std::stable_sort(list.begin(), list.end(), [](const Truth& a, const Truth& b) { return a.et > b.et; });
  if (list.size() > 8) list.resize(8);
  return list;
}

unsigned Gen::uniform(unsigned lo, unsigned hi) {
  return std::uniform_int_distribution<unsigned>(lo, hi)(rng_);
}

bool Gen::chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

int Gen::random_z0() { return static_cast<int>(uniform(0, 31)) - 16; }

unsigned Gen::spectrum(unsigned lo, unsigned mean, unsigned hi) {
  double x = std::exponential_distribution<double>(1.0 / std::max(mean, 1u))(rng_);
  return static_cast<unsigned>(std::min<double>(lo + std::floor(x), hi));
}

void Gen::pileup(Event& event, double occupancy, unsigned max_code, unsigned min_code) {
  for (int r = 0; r < kRings; ++r)
    for (int c = 0; c < kColumns; ++c) {
      if (!chance(occupancy)) continue;
      unsigned code = uniform(min_code, max_code);
      if (chance(0.5))
        event.em[r][c] = std::max<unsigned>(event.em[r][c], code);
      else
        event.had[r][c] = std::max<unsigned>(event.had[r][c], code);
    }
}

void Gen::random_codes(Event& event) {
  for (int r = 0; r < kRings; ++r)
    for (int c = 0; c < kColumns; ++c) {
      event.em[r][c] = static_cast<uint8_t>(uniform(0, 255));
      event.had[r][c] = static_cast<uint8_t>(uniform(0, 255));
    }
}

void Gen::shower(Event& event, int ring, int col, unsigned et, bool electron, int z0) {
  // 70% in the seed, 20% in the next column and 10% in the next ring,
  // all inside the seed's first window
  auto put = [&](int r, int c, unsigned value) {
    if (r < 0 || r >= kRings) return;
    c = (c + kColumns) % kColumns;
    event.em[r][c] = static_cast<uint8_t>(encode(value));
  };
  unsigned seed = et * 7 / 10;
  unsigned side = et * 2 / 10;
  unsigned below = et - seed - side;
  int next_ring = ring + 1 < kRings ? ring + 1 : ring - 1;
  put(ring, col, seed);
  put(ring, col + 1, side);
  put(next_ring, col, below);
  event.had[ring][col] = 0;
  event.truth.push_back({electron ? Truth::electron : Truth::photon, ring, col, et});

  if (electron) {
    int slot = free_track_slot(event);
    if (slot < 0) return;
    Track& t = event.tracks[slot];
    t.valid = true;
    t.quality = 3;
    t.charge = uniform(0, 1);
    t.eta = static_cast<unsigned>(std::clamp(4 * ring + 2 + static_cast<int>(uniform(0, 2)) - 1, 0, 79));
    t.phi = static_cast<unsigned>((4 * col + 2 + static_cast<int>(uniform(0, 2)) - 1 + 256) % 256);
    t.z0 = z0 == kAnyZ0 ? random_z0() : std::clamp(z0, -16, 15);
    t.pt_code = encode(et);
  }
}

void Gen::supertower(Event& event, int row, int stcol, unsigned et) {
  // towers hold up to 952 each, so larger deposits use EM and HAD
  unsigned left = et;
  for (int q = 0; q < 4 && left; ++q) {
    int r = 2 * row + q / 2;
    int c = (2 * stcol + q % 2) % kColumns;
    unsigned share = (q == 3) ? left : std::min(left, (et + 3) / 4);
    unsigned em_part = std::min(share, 60u);
    unsigned had_part = std::min(share - em_part, 60u);
    // codes below 64 are linear, so small deposits land exactly
    event.em[r][c] = static_cast<uint8_t>(em_part);
    event.had[r][c] = static_cast<uint8_t>(had_part);
    left -= em_part + had_part;
  }
  if (left) {
    int r = 2 * row, c = (2 * stcol) % kColumns;
    event.had[r][c] = static_cast<uint8_t>(encode(decode(event.had[r][c]) + left));
  }
}

void Gen::jet(Event& event, int row, int stcol, unsigned et) {
  supertower(event, row, stcol, et);
  event.truth.push_back({Truth::jet, row, stcol, et});
}

void Gen::st_deposit(Event& event, int row, int stcol, unsigned et, unsigned had_percent) {
  if (row < 0 || row >= kStRows) return;
  // every part of 63 or less has a linear code, so each channel lands exactly up to 252
  unsigned had = et * had_percent / 100;
  if (et <= 504) had = std::clamp(had, et > 252 ? et - 252 : 0u, std::min(et, 252u));
  unsigned em = et - had;
  for (int q = 0; q < 4; ++q) {
    int r = 2 * row + q / 2;
    int c = (2 * ((stcol % kStColumns + kStColumns) % kStColumns) + q % 2) % kColumns;
    unsigned em_part = em / 4 + (static_cast<unsigned>(q) < em % 4 ? 1 : 0);
    unsigned had_part = had / 4 + (static_cast<unsigned>(q) < had % 4 ? 1 : 0);
    event.em[r][c] = static_cast<uint8_t>(em_part < 64 ? em_part : encode(em_part));
    event.had[r][c] = static_cast<uint8_t>(had_part < 64 ? had_part : encode(had_part));
  }
}

namespace {

const int kNeighbour[8][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1}, {0, 1}, {1, -1}, {1, 0}, {1, 1}};
const int kEdge[4] = {1, 3, 4, 6};   // up, left, right, down among the neighbours

}  // namespace

void Gen::tau(Event& event, const TauShower& s) {
  st_deposit(event, s.row, s.col, s.et);
  int partner = s.partner >= 0 ? kEdge[s.partner] : -1;
  for (int k = 0; k < 8; ++k) {
    int r = s.row + kNeighbour[k][0], c = s.col + kNeighbour[k][1];
    if (k == partner)
      st_deposit(event, r, c, s.partner_et);
    else if ((s.ring >> k) & 1u)
      st_deposit(event, r, c, s.ring_et);
  }
  mark_tau(event, s.row, s.col);
}

TauShower Gen::random_tau(int row, int col, unsigned et, bool isolated) {
  TauShower s;
  s.row = row;
  s.col = (col % kStColumns + kStColumns) % kStColumns;
  s.et = et;
  auto inside = [&](int k) { return row + kNeighbour[k][0] >= 0 && row + kNeighbour[k][0] < kStRows; };
  if (chance(0.5)) {
    do s.partner = static_cast<int>(uniform(0, 3));
    while (!inside(kEdge[s.partner]));
    s.partner_et = et * uniform(20, 80) / 100;
  }
  if (!isolated) {
    for (int k = 0; k < 8; ++k)
      if (inside(k) && !(s.partner >= 0 && kEdge[s.partner] == k) && chance(0.6)) s.ring |= 1u << k;
    s.ring_et = et * uniform(15, 45) / 100;
  }
  return s;
}

void Gen::mark_tau(Event& event, int row, int stcol) {
  Truth t{Truth::tau, row, (stcol % kStColumns + kStColumns) % kStColumns, 0};
  event.truth.push_back(t);
}

int Gen::free_track_slot(const Event& event) {
  std::vector<int> free;
  for (int i = 0; i < kTracks; ++i)
    if (!event.tracks[i].valid) free.push_back(i);
  if (free.empty()) return -1;
  return free[uniform(0, static_cast<unsigned>(free.size() - 1))];
}

void Gen::stray_tracks(Event& event, int count, const std::vector<std::pair<int, int>>& keep_out,
                       unsigned deta, unsigned dphi) {
  for (int placed = 0, tries = 0; placed < count && tries < 1000; ++tries) {
    Track t;
    t.valid = true;
    t.quality = uniform(0, 3);
    t.charge = uniform(0, 1);
    t.eta = uniform(0, 79);
    t.phi = uniform(0, 255);
    t.z0 = random_z0();
    t.pt_code = encode(uniform(1, 200));
    bool clear = true;
    for (auto [ring, col] : keep_out) {
      int de = std::abs(static_cast<int>(t.eta) - (4 * ring + 2));
      int dp = (static_cast<int>(t.phi) - (4 * col + 2) + 512) % 256;
      dp = std::min(dp, 256 - dp);
      if (de <= static_cast<int>(deta) + 1 && dp <= static_cast<int>(dphi) + 1) clear = false;
    }
    if (!clear) continue;
    int slot = free_track_slot(event);
    if (slot < 0) return;
    event.tracks[slot] = t;
    ++placed;
  }
}

int Gen::vertices(Event& event, const std::vector<std::pair<int, int>>& centres, const VertexPlan& plan) {
  auto place = [&](int z0, unsigned quality, unsigned pt, int eta, int phi) {
    int slot = free_track_slot(event);
    if (slot < 0) return;
    Track& t = event.tracks[slot];
    t.valid = true;
    t.quality = quality;
    t.charge = uniform(0, 1);
    t.eta = static_cast<unsigned>(std::clamp(eta, 0, 79));
    t.phi = static_cast<unsigned>((phi % 256 + 256) % 256);
    t.z0 = std::clamp(z0, -16, 15);
    t.pt_code = encode(pt);
  };
  auto spread = [&](int z0, unsigned wide) {
    return z0 + static_cast<int>(uniform(0, 2 * wide)) - static_cast<int>(wide);
  };

  // the primary vertex keeps off the ends, so its spread stays in range
  int primary = static_cast<int>(uniform(0, 27)) - 14;
  if (plan.primary) {
    int count = static_cast<int>(uniform(2, static_cast<unsigned>(std::max(plan.primary_tracks, 2))));
    for (int i = 0; i < count; ++i)
      place(spread(primary, chance(0.8) ? 1 : 2), chance(0.8) ? uniform(2, 3) : uniform(0, 1),
            spectrum(2, plan.primary_mean, 952), static_cast<int>(uniform(0, 79)), static_cast<int>(uniform(0, 255)));
  }

  for (int v = 0; v < plan.pileup_vertices; ++v) {
    int z0 = random_z0();
    int count = static_cast<int>(uniform(1, static_cast<unsigned>(std::max(plan.pileup_tracks, 1))));
    for (int i = 0; i < count; ++i)
      place(spread(z0, 1), uniform(0, 3), spectrum(1, plan.pileup_mean, 200), static_cast<int>(uniform(0, 79)),
            static_cast<int>(uniform(0, 255)));
  }

  // soft tracks of any vertex inside or just beyond the windows of each shower
  const int reach = static_cast<int>(plan.window_reach);
  for (auto [ring, col] : centres) {
    int count = plan.window_tracks > 0 ? static_cast<int>(uniform(0, static_cast<unsigned>(plan.window_tracks))) : 0;
    for (int i = 0; i < count; ++i) {
      int z0 = chance(0.3) ? spread(primary, 2) : random_z0();
      int eta = 4 * ring + 2 + static_cast<int>(uniform(0, 2 * reach)) - reach;
      int phi = 4 * col + 2 + static_cast<int>(uniform(0, 2 * reach)) - reach;
      place(z0, uniform(0, 3), spectrum(1, plan.pileup_mean, 120), eta, phi);
    }
  }
  return primary;
}

void Gen::muon(Event& event, int index, unsigned eta, unsigned phi, unsigned pt, unsigned quality) {
  Muon& m = event.muons[index];
  m.valid = true;
  m.eta = eta & 0x7F;
  m.phi = phi & 0xFF;
  m.pt = pt & 0x1FF;
  m.quality = quality & 0xF;
  m.charge = uniform(0, 1);
  event.truth.push_back({Truth::muon, static_cast<int>(m.eta), static_cast<int>(m.phi), m.pt});
}

void Gen::random_muons(Event& event, int count) {
  for (int i = 0; i < count; ++i) {
    int index = static_cast<int>(uniform(0, kMuons - 1));
    if (event.muons[index].valid) continue;
    muon(event, index, uniform(0, 79), uniform(0, 255), uniform(0, 511), uniform(0, 15));
  }
}

}  // namespace tb
