#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "eul_model.h"

namespace eul {
namespace calc {

namespace {

int wrap(int x, int n) { return ((x % n) + n) % n; }

uint16_t em_at(const TowerGrid& g, int r, int c) {
  if (r < 0 || r >= kRings) return 0;
  return g[r][wrap(c, kCols)].em;
}

uint32_t eh_at(const TowerGrid& g, int r, int c) {
  if (r < 0 || r >= kRings) return 0;
  const Tower& t = g[r][wrap(c, kCols)];
  return uint32_t(t.em) + t.had;
}

uint32_t st_at(const StGrid& st, int i, int j) {
  if (i < 0 || i >= kRows) return 0;
  return st[i][wrap(j, kStCols)];
}

int phi_dist(int a, int b) {
  int d1 = wrap(a - b, 256);
  int d2 = wrap(b - a, 256);
  return std::min(d1, d2);
}

int32_t sat16(int64_t x) { return int32_t(std::max<int64_t>(-32768, std::min<int64_t>(32767, x))); }

}  // namespace

// calorimeter

uint32_t decode(uint8_t code) {
  uint32_t x = code;
  if (x < 64) return x;
  if (x < 128) return 2 * x - 64;
  if (x < 192) return 4 * x - 320;
  return 8 * x - 1088;
}

CalResult calorimeter(const CodeGrid& em_code, const CodeGrid& had_code, const CalConfig& cfg) {
  CalResult out;
  for (int r = 0; r < kRings; ++r) {
    int occ = 0;
    for (int c = 0; c < kCols; ++c) {
      bool masked = cfg.dead[r][c] || cfg.hot[r][c];
      if (!masked && std::max(em_code[r][c], had_code[r][c]) > cfg.occ_thr) ++occ;
    }
    out.occ[r] = uint8_t(occ);
    int bin = std::min(occ / 4, 15);
    for (int c = 0; c < kCols; ++c) {
      uint32_t em = 0, had = 0;
      if (!(cfg.dead[r][c] || cfg.hot[r][c])) {
        em = std::min<uint32_t>(decode(em_code[r][c]) * cfg.em_gain[r] / 64, 1023);
        had = std::min<uint32_t>(decode(had_code[r][c]) * cfg.had_gain[r] / 64, 1023);
      }
      int pe = cfg.pu_em[r][bin], ph = cfg.pu_had[r][bin];
      out.towers[r][c].em = uint16_t(std::max<int>(int(em) - pe, 0));
      out.towers[r][c].had = uint16_t(std::max<int>(int(had) - ph, 0));
    }
  }
  return out;
}

// e/gamma

bool egc_seed(const TowerGrid& g, int r, int c, uint16_t seed_thr) {
  uint16_t e = em_at(g, r, c);
  if (e <= seed_thr) return false;
  static const int earlier[4][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1}};
  static const int later[4][2] = {{0, 1}, {1, -1}, {1, 0}, {1, 1}};
  for (auto& d : earlier)
    if (!(e > em_at(g, r + d[0], c + d[1]))) return false;
  for (auto& d : later)
    if (!(e >= em_at(g, r + d[0], c + d[1]))) return false;
  return true;
}

EgcRows egc(const TowerGrid& g, const EgcConfig& cfg) {
  EgcRows rows{};
  for (int r = 0; r < kRings; ++r) {
    for (int c = 0; c < kCols; ++c) {
      if (!egc_seed(g, r, c, cfg.seed_thr)) continue;

      // cluster window, first on a tie
      static const int quad[4][2] = {{0, 0}, {0, -1}, {-1, 0}, {-1, -1}};
      int best = 0;
      uint32_t best_em = 0;
      for (int q = 0; q < 4; ++q) {
        uint32_t s = 0;
        for (int dr = 0; dr < 2; ++dr)
          for (int dc = 0; dc < 2; ++dc) s += em_at(g, r + quad[q][0] + dr, c + quad[q][1] + dc);
        if (q == 0 || s > best_em) {
          best = q;
          best_em = s;
        }
      }
      uint32_t e_sum = 0, h_sum = 0, clus_eh = 0;
      for (int dr = 0; dr < 2; ++dr)
        for (int dc = 0; dc < 2; ++dc) {
          int rr = r + quad[best][0] + dr, cc = c + quad[best][1] + dc;
          e_sum += em_at(g, rr, cc);
          clus_eh += eh_at(g, rr, cc);
        }
      h_sum = clus_eh - e_sum;

      uint32_t ring5 = 0;
      for (int dr = -2; dr <= 2; ++dr)
        for (int dc = -2; dc <= 2; ++dc) ring5 += eh_at(g, r + dr, c + dc);
      uint32_t iso = ring5 - clus_eh;

      if (64u * h_sum > uint32_t(cfg.had_frac) * e_sum) continue;
      if (64u * iso > uint32_t(cfg.iso_frac) * e_sum) continue;
      EgCand& k = rows[r / 2][c / 2];
      k.valid = true;
      k.eta = uint8_t(r);
      k.phi = uint8_t(c);
      k.et = uint16_t(e_sum);
    }
  }
  return rows;
}

// jets

StGrid super_towers(const TowerGrid& g) {
  StGrid st{};
  for (int i = 0; i < kRows; ++i)
    for (int j = 0; j < kStCols; ++j) {
      uint32_t s = 0;
      for (int dr = 0; dr < 2; ++dr)
        for (int dc = 0; dc < 2; ++dc) s += eh_at(g, 2 * i + dr, 2 * j + dc);
      st[i][j] = uint16_t(s);
    }
  return st;
}

uint32_t jet_central(const StGrid& st, int i, int j) {
  return st_at(st, i - 1, j) + st_at(st, i - 1, j + 1) + st_at(st, i, j) + st_at(st, i, j + 1);
}

uint32_t jet_window(const StGrid& st, int i, int j) {
  uint32_t s = 0;
  for (int a = i - 2; a <= i + 1; ++a)
    for (int b = j - 1; b <= j + 2; ++b) s += st_at(st, a, b);
  return s;
}

bool jet_local_max(const StGrid& st, int i, int j) {
  uint32_t c = jet_central(st, i, j);
  if (c == 0) return false;
  static const int earlier[4][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1}};
  static const int later[4][2] = {{0, 1}, {1, -1}, {1, 0}, {1, 1}};
  for (auto& d : earlier) {
    int a = i + d[0];
    if (a < 0 || a >= kRows) continue;
    if (!(c > jet_central(st, a, j + d[1]))) return false;
  }
  for (auto& d : later) {
    int a = i + d[0];
    if (a < 0 || a >= kRows) continue;
    if (!(c >= jet_central(st, a, j + d[1]))) return false;
  }
  return true;
}

uint32_t jet_et(const StGrid& st, const Occupancy& occ, const JetConfig& cfg, int i, int j) {
  int rows_in = 0;
  uint32_t o = 0;
  for (int a = i - 2; a <= i + 1; ++a) {
    if (a < 0 || a >= kRows) continue;
    ++rows_in;
    o += occ[2 * a] + occ[2 * a + 1];
  }
  uint32_t area = 16u * rows_in;
  int bin = std::min<int>(int(o / 32), 15);
  uint32_t pu = area * cfg.density[bin] / 16;
  int64_t et = int64_t(jet_window(st, i, j)) - pu;
  return uint32_t(std::min<int64_t>(std::max<int64_t>(et, 0), 65535));
}

JetRows jets(const StGrid& st, const Occupancy& occ, const JetConfig& cfg) {
  JetRows rows{};
  for (int i = 0; i < kRows; ++i)
    for (int j = 0; j < kStCols; ++j) {
      if (!jet_local_max(st, i, j)) continue;
      uint32_t et = jet_et(st, occ, cfg, i, j);
      if (et < cfg.thr) continue;
      Jet& s = rows[i][j / 2];
      s.valid = true;
      s.eta = uint8_t(i);
      s.phi = uint8_t(j);
      s.et = et;
    }
  return rows;
}

JetRows jets(const TowerGrid& g, const Occupancy& occ, const JetConfig& cfg) { return jets(super_towers(g), occ, cfg); }

// taus

bool tau_seed(const StGrid& st, int i, int j, uint16_t seed_thr) {
  uint32_t s = st_at(st, i, j);
  if (s <= seed_thr) return false;
  static const int earlier[4][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1}};
  static const int later[4][2] = {{0, 1}, {1, -1}, {1, 0}, {1, 1}};
  for (auto& d : earlier)
    if (!(s > st_at(st, i + d[0], j + d[1]))) return false;
  for (auto& d : later)
    if (!(s >= st_at(st, i + d[0], j + d[1]))) return false;
  return true;
}

uint32_t tau_et(const StGrid& st, int i, int j) {
  static const int edge[4][2] = {{-1, 0}, {0, -1}, {0, 1}, {1, 0}};
  uint32_t best = 0;
  for (auto& d : edge) best = std::max(best, st_at(st, i + d[0], j + d[1]));
  return st_at(st, i, j) + best;
}

uint32_t tau_iso_energy(const StGrid& st, int i, int j) {
  uint32_t s = 0;
  for (int a = i - 1; a <= i + 1; ++a)
    for (int b = j - 1; b <= j + 1; ++b) s += st_at(st, a, b);
  return s - tau_et(st, i, j);
}

TauRows taus(const StGrid& st, const TauConfig& cfg) {
  TauRows rows{};
  for (int i = 0; i < kRows; ++i)
    for (int j = 0; j < kStCols; ++j) {
      if (!tau_seed(st, i, j, cfg.seed_thr)) continue;
      uint32_t t = tau_et(st, i, j);
      Tau& k = rows[i][j / 2];
      k.valid = true;
      k.iso = 64ull * tau_iso_energy(st, i, j) <= uint64_t(cfg.iso_frac) * t;
      k.eta = uint8_t(i);
      k.phi = uint8_t(j);
      k.et = uint16_t(t);
    }
  return rows;
}

// energy sums

namespace {
const int32_t kMag[16] = {65457, 64827, 63572, 61705, 59244, 56212, 52639, 48559,
                          44011, 39040, 33692, 28020, 22078, 15924, 9616,  3216};
}

int32_t tower_cos(int c) {
  c = wrap(c, kCols);
  int q = c / 16, k = c % 16;
  switch (q) {
    case 0: return kMag[k];
    case 1: return -kMag[15 - k];
    case 2: return -kMag[k];
    default: return kMag[15 - k];
  }
}

int32_t tower_sin(int c) {
  c = wrap(c, kCols);
  int q = c / 16, k = c % 16;
  switch (q) {
    case 0: return kMag[15 - k];
    case 1: return kMag[k];
    case 2: return -kMag[15 - k];
    default: return -kMag[k];
  }
}

int32_t jet_cos(int m) {
  static const int32_t mag[9] = {32768, 32138, 30274, 27246, 23170, 18205, 12540, 6393, 0};
  m = wrap(m, 32);
  int q = m / 8, k = m % 8;
  switch (q) {
    case 0: return mag[k];
    case 1: return -mag[8 - k];
    case 2: return -mag[k];
    default: return mag[8 - k];
  }
}

Sums sums(const TowerGrid& g, const JetRows& jr, const SumConfig& cfg) {
  Sums s;
  int64_t ex = 0, ey = 0;
  for (int c = 0; c < kCols; ++c) {
    uint32_t col = 0;
    for (int r = 0; r < kRings; ++r) col += eh_at(g, r, c);
    s.et += col;
    ex += int64_t(col) * tower_cos(c);
    ey += int64_t(col) * tower_sin(c);
  }
  s.ex = int32_t(ex >> 16);
  s.ey = int32_t(ey >> 16);

  int64_t hx = 0, hy = 0;
  for (auto& row : jr)
    for (auto& j : row) {
      if (!j.valid || j.et < cfg.ht_jet_thr) continue;
      int m = (j.phi + 1) % 32;
      s.ht += j.et;
      hx += int64_t(j.et) * jet_cos(m);
      hy += int64_t(j.et) * jet_cos(wrap(m - 8, 32));
    }
  s.htx = int32_t(hx >> 15);
  s.hty = int32_t(hy >> 15);

  auto sq = [](int32_t v) { return uint32_t(int64_t(v) * v); };
  s.met2 = sq(sat16(s.ex >> 4)) + sq(sat16(s.ey >> 4));
  s.mht2 = sq(sat16(s.htx >> 4)) + sq(sat16(s.hty >> 4));

  for (int t = 0; t < 8; ++t) {
    if (s.et >= cfg.et_thr[t]) s.bits |= 1u << t;
    if (s.ht >= cfg.ht_thr[t]) s.bits |= 1u << (8 + t);
    if (s.met2 >= cfg.met2_thr[t]) s.bits |= 1u << (16 + t);
    if (s.mht2 >= cfg.mht2_thr[t]) s.bits |= 1u << (24 + t);
  }
  return s;
}

// muons

uint8_t muon_code(uint16_t pt, const MuonConfig& cfg) {
  uint8_t n = 0;
  for (auto t : cfg.pt_thr)
    if (pt >= t) ++n;
  return n;
}

uint32_t muon_iso_sum(const StGrid& st, uint8_t eta, uint8_t phi) {
  int a = eta / 8, b = phi / 8;
  uint32_t s = 0;
  for (int i = a - 1; i <= a + 1; ++i)
    for (int j = b - 1; j <= b + 1; ++j) s += st_at(st, i, j);
  return s;
}

MuonSet muons(const MuonSet& in, const StGrid& st, const MuonConfig& cfg) {
  MuonSet m = in;
  for (auto& x : m) {
    x.code = muon_code(x.pt, cfg);
    x.isolated = muon_iso_sum(st, x.eta, x.phi) <= cfg.iso_thr;
    x.duplicate = false;
  }
  for (int a = 0; a < 4; ++a)
    for (int jx = 0; jx < 4; ++jx) {
      const Muon& x = m[4 * a + jx];
      if (!x.valid) continue;
      bool dup = false;
      for (int side : {-1, 1}) {
        int b = wrap(a + side, 4);
        for (int jy = 0; jy < 4; ++jy) {
          const Muon& y = m[4 * b + jy];
          if (!y.valid) continue;
          if (std::abs(int(x.eta) - int(y.eta)) > cfg.dup_deta) continue;
          if (phi_dist(x.phi, y.phi) > cfg.dup_dphi) continue;
          if (y.code > x.code || (y.code == x.code && b == wrap(a - 1, 4))) dup = true;
        }
      }
      m[4 * a + jx].duplicate = dup;
    }
  for (auto& x : m)
    if (x.duplicate) x.valid = false;
  return m;
}

// sorting

std::vector<int> sort_desc(const std::vector<uint32_t>& key, const std::vector<bool>& valid, int n_out) {
  std::vector<int> idx;
  for (size_t i = 0; i < key.size(); ++i)
    if (valid[i]) idx.push_back(int(i));
  std::stable_sort(idx.begin(), idx.end(), [&](int a, int b) { return key[a] > key[b]; });
  if (int(idx.size()) > n_out) idx.resize(n_out);
  return idx;
}

// the valid objects of all rows in input order, stable-sorted by ET
template <size_t N, class Rows>
auto sort_rows(const Rows& rows) {
  using Object = typename Rows::value_type::value_type;
  std::vector<uint32_t> key;
  std::vector<bool> valid;
  std::vector<Object> flat;
  for (auto& row : rows)
    for (auto& object : row) {
      flat.push_back(object);
      key.push_back(object.et);
      valid.push_back(object.valid);
    }
  std::array<Object, N> out{};
  auto idx = sort_desc(key, valid, int(N));
  for (size_t i = 0; i < idx.size(); ++i) out[i] = flat[idx[i]];
  return out;
}

std::array<EgCand, kSortedEg> sort_egc(const EgcRows& rows) { return sort_rows<kSortedEg>(rows); }

std::array<Jet, kSortedJets> sort_jets(const JetRows& rows) { return sort_rows<kSortedJets>(rows); }

std::array<Tau, kSortedTaus> sort_taus(const TauRows& rows) { return sort_rows<kSortedTaus>(rows); }

std::array<Muon, kSortedMuons> sort_muons(const MuonSet& mu) {
  std::vector<uint32_t> key;
  std::vector<bool> valid;
  for (auto& m : mu) {
    key.push_back(m.pt);
    valid.push_back(m.valid);
  }
  std::array<Muon, kSortedMuons> out{};
  auto idx = sort_desc(key, valid, kSortedMuons);
  for (size_t i = 0; i < idx.size(); ++i) out[i] = mu[idx[i]];
  return out;
}

// tracks

Track track_from_word(uint32_t w) {
  Track t;
  t.valid = (w >> 31) & 1;
  t.quality = uint8_t((w >> 29) & 3);
  t.charge = (w >> 28) & 1;
  t.phi = uint8_t(w >> 20);
  t.eta = uint8_t((w >> 13) & 0x7F);
  int z = int((w >> 8) & 31);
  t.z0 = int8_t(z >= 16 ? z - 32 : z);
  t.code = uint8_t(w);
  t.pt = uint16_t(decode(t.code));
  return t;
}

int z_bin(const Track& t) { return (t.z0 + 16) & 31; }

// primary vertex

ZHistogram vertex_histogram(const TrackSet& tracks, const TrkConfig& cfg) {
  ZHistogram h{};
  for (auto& t : tracks) {
    if (!t.valid || t.quality < cfg.vtx_qmin) continue;
    h[z_bin(t)] += std::min<uint32_t>(t.pt, cfg.vtx_pt_max);
  }
  return h;
}

ZHistogram vertex_windows(const ZHistogram& h) {
  ZHistogram w{};
  for (int m = 0; m < kZBins; ++m) {
    w[m] = h[m];
    if (m > 0) w[m] += h[m - 1];
    if (m + 1 < kZBins) w[m] += h[m + 1];
  }
  return w;
}

Vertex vertex(const ZHistogram& h) {
  ZHistogram w = vertex_windows(h);
  Vertex v;
  uint32_t top = 0;
  for (int m = 0; m < kZBins; ++m)
    if (w[m] > top) {
      top = w[m];
      v.bin = uint8_t(m);
    }
  v.found = top > 0;
  return v;
}

Vertex vertex(const TrackSet& tracks, const TrkConfig& cfg) { return vertex(vertex_histogram(tracks, cfg)); }

bool associated(const Track& t, const Vertex& v, const TrkConfig& cfg) {
  return v.found && std::abs(z_bin(t) - int(v.bin)) <= cfg.vtx_dz;
}

// track matching and isolation

bool in_match_window(const Track& t, const EgCand& e, const Vertex& v, const TrkConfig& cfg) {
  if (!t.valid || t.quality < cfg.qmin) return false;
  if (std::abs(int(t.eta) - (4 * e.eta + 2)) > cfg.deta) return false;
  if (phi_dist(t.phi, 4 * e.phi + 2) > cfg.dphi) return false;
  return !cfg.assoc_match || associated(t, v, cfg);
}

bool in_iso_set(const Track& t, const EgCand& e, const Vertex& v, const TrkConfig& cfg) {
  if (!t.valid || t.quality < cfg.iso_qmin) return false;
  if (std::abs(int(t.eta) - (4 * e.eta + 2)) > cfg.iso_deta) return false;
  if (phi_dist(t.phi, 4 * e.phi + 2) > cfg.iso_dphi) return false;
  return !cfg.assoc_iso || associated(t, v, cfg);
}

// equal pT goes to a track of the isolation set, then to the lowest index
int best_track(const EgCand& e, const TrackSet& tracks, const Vertex& v, const TrkConfig& cfg) {
  int best = -1;
  bool best_iso = false;
  for (int i = 0; i < kTracks; ++i) {
    const Track& t = tracks[i];
    if (!in_match_window(t, e, v, cfg)) continue;
    bool iso = in_iso_set(t, e, v, cfg);
    if (best < 0 || t.pt > tracks[best].pt || (t.pt == tracks[best].pt && iso && !best_iso)) {
      best = i;
      best_iso = iso;
    }
  }
  return best;
}

IsoSum track_iso_sum(const EgCand& e, const TrackSet& tracks, const Vertex& v, const TrkConfig& cfg) {
  uint32_t sum = 0;
  for (auto& t : tracks)
    if (in_iso_set(t, e, v, cfg)) sum += t.pt;
  IsoSum r;
  r.total = std::min<uint32_t>(sum, 32767);
  int best = best_track(e, tracks, v, cfg);
  uint32_t p = best >= 0 && in_iso_set(tracks[best], e, v, cfg) ? tracks[best].pt : 0;
  r.rest = r.total - p;
  return r;
}

bool track_isolated(const EgCand& e, const TrackSet& tracks, const Vertex& v, const TrkConfig& cfg) {
  if (!e.valid) return false;
  IsoSum s = track_iso_sum(e, tracks, v, cfg);
  return 64ull * s.rest <= uint64_t(cfg.iso_frac) * e.et;
}

std::array<bool, kSortedEg> track_isolation(const std::array<EgCand, kSortedEg>& eg, const TrackSet& tracks,
                                            const Vertex& v, const TrkConfig& cfg) {
  std::array<bool, kSortedEg> out{};
  for (int i = 0; i < kSortedEg; ++i) out[i] = track_isolated(eg[i], tracks, v, cfg);
  return out;
}

uint8_t track_category(const EgCand& e, const TrackSet& tracks, const Vertex& v, const TrkConfig& cfg) {
  if (!e.valid) return 0;
  int best = best_track(e, tracks, v, cfg);
  if (best < 0) return 0;
  uint32_t p16 = 16u * tracks[best].pt;
  if (p16 >= uint32_t(cfg.ratio_lo) * e.et && p16 <= uint32_t(cfg.ratio_hi) * e.et) return 1;
  return 2;
}

std::array<uint8_t, kSortedEg> track_categories(const std::array<EgCand, kSortedEg>& eg, const TrackSet& tracks,
                                                const Vertex& v, const TrkConfig& cfg) {
  std::array<uint8_t, kSortedEg> out{};
  for (int i = 0; i < kSortedEg; ++i) out[i] = track_category(eg[i], tracks, v, cfg);
  return out;
}

uint8_t track_category(const EgCand& e, const TrackSet& tracks, const TrkConfig& cfg) {
  return track_category(e, tracks, vertex(tracks, cfg), cfg);
}

std::array<uint8_t, kSortedEg> track_categories(const std::array<EgCand, kSortedEg>& eg, const TrackSet& tracks,
                                                const TrkConfig& cfg) {
  return track_categories(eg, tracks, vertex(tracks, cfg), cfg);
}

// decision

namespace {

uint32_t field(const CondWord& w, int lo, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; ++b) {
    int bit = lo + b;
    v |= uint64_t((w[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return uint32_t(v);
}

struct ListCuts {
  int list;
  uint32_t thr, eta_min, eta_max, sel;
};

bool passes(const PairObject& o, const ListCuts& c) {
  if (!o.valid || o.list != c.list) return false;
  if (o.et < c.thr || o.eta < c.eta_min || o.eta > c.eta_max) return false;
  if (o.list == 0) return ((c.sel >> o.cat) & 1) && (!((c.sel >> 3) & 1) || o.isolated);
  if (o.list == 2) return o.quality >= (c.sel & 15) && (!((c.sel >> 4) & 1) || o.isolated);
  if (o.list == 4) return !(c.sel & 1) || o.isolated;
  return true;
}

int list_size(int list) {
  if (list == 0) return kSortedEg;
  if (list == 1) return kSortedJets;
  if (list == 2) return kSortedMuons;
  if (list == 4) return kSortedTaus;
  return 0;
}

}  // namespace

CondWord cond_word(uint64_t low) {
  CondWord w{};
  w[0] = uint32_t(low);
  w[1] = uint32_t(low >> 32);
  return w;
}

PairObject pair_object(const Lists& l, int list, int rank) {
  PairObject o;
  o.list = list;
  o.rank = rank;
  if (list == 0) {
    const EgCand& e = l.eg[rank];
    o.valid = e.valid;
    o.et = e.et;
    o.eta = e.eta;
    o.y = 4u * e.eta + 2;
    o.p = 4u * e.phi + 2;
    o.cat = l.cat[rank];
    o.isolated = e.valid && l.trk_iso[rank];
  } else if (list == 1) {
    const Jet& j = l.jet[rank];
    o.valid = j.valid;
    o.et = j.et;
    o.eta = j.eta;
    o.y = 8u * j.eta;
    o.p = (8u * j.phi + 8) % 256;
  } else if (list == 2) {
    const Muon& m = l.mu[rank];
    o.valid = m.valid;
    o.et = m.pt;
    o.eta = m.eta;
    o.y = m.eta;
    o.p = m.phi;
    o.quality = m.quality;
    o.isolated = m.isolated;
  } else if (list == 4) {
    const Tau& k = l.tau[rank];
    o.valid = k.valid;
    o.et = k.et;
    o.eta = k.eta;
    o.isolated = k.iso;
  }
  return o;
}

int pair_deta(const PairObject& a, const PairObject& b) { return std::abs(int(a.y) - int(b.y)); }

int pair_dphi(const PairObject& a, const PairObject& b) {
  int d = (int(a.p) - int(b.p) + 256) % 256;
  return std::min(d, 256 - d);
}

// std::round takes halves away from zero
int32_t pair_cosh(int deta) { return int32_t(std::round(1024.0 * std::cosh(0.025 * deta))); }

int32_t pair_cos(int dphi) { return int32_t(std::round(1024.0 * std::cos(2.0 * std::acos(-1.0) * dphi / 256.0))); }

uint32_t pair_m2(uint32_t e1, uint32_t e2, int deta, int dphi) {
  static const auto ch = [] {
    std::array<int32_t, 128> t{};
    for (int d = 0; d < 128; ++d) t[d] = pair_cosh(d);
    return t;
  }();
  static const auto cs = [] {
    std::array<int32_t, 129> t{};
    for (int q = 0; q <= 128; ++q) t[q] = pair_cos(q);
    return t;
  }();
  int64_t diff = int64_t(ch[deta & 127]) - cs[std::min(dphi, 128)];
  uint64_t m2 = uint64_t(e1) * e2 * uint64_t(diff) / 512;
  return m2 > 0xFFFFFFFFull ? 0xFFFFFFFFu : uint32_t(m2);
}

bool condition(uint64_t low, const Lists& l) { return condition(cond_word(low), l); }

bool condition(const CondWord& w, const Lists& l) {
  int type = int(field(w, 0, 3));
  if (type == 3) return true;
  if (type == 2) return (l.sum_bits >> field(w, 3, 5)) & 1;
  if (type == 5) return l.score >= int16_t(field(w, 5, 16));
  if (type != 1 && type != 4) return false;

  int list_a = int(field(w, 3, 2) | (field(w, 52, 1) << 2));
  ListCuts a{list_a, field(w, 5, 16), field(w, 21, 7), field(w, 28, 7), field(w, 35, 8)};

  if (type == 1) {
    uint32_t n = 0;
    for (int i = 0; i < list_size(a.list); ++i) n += passes(pair_object(l, a.list, i), a);
    return n >= field(w, 43, 4);
  }

  // pair over the leading four of each list
  int list_b = int(field(w, 47, 2) | (field(w, 53, 1) << 2));
  ListCuts b{list_b, field(w, 64, 16), field(w, 80, 7), field(w, 87, 7), field(w, 56, 8)};
  bool deta_on = field(w, 49, 1), dphi_on = field(w, 50, 1), m2_on = field(w, 51, 1);
  uint32_t dphi_min = field(w, 96, 8), dphi_max = field(w, 104, 8);
  uint32_t deta_min = field(w, 112, 7), deta_max = field(w, 119, 7);
  uint32_t m2_min = field(w, 128, 32), m2_max = field(w, 160, 32);
  // codes 3 and 5 to 7 have no objects, and taus form no pairs
  if (a.list > 2 || b.list > 2) return false;

  auto windows = [&](const PairObject& x, const PairObject& y) {
    uint32_t deta = uint32_t(pair_deta(x, y)), dphi = uint32_t(pair_dphi(x, y));
    if (deta_on && (deta < deta_min || deta > deta_max)) return false;
    if (dphi_on && (dphi < dphi_min || dphi > dphi_max)) return false;
    if (m2_on) {
      uint32_t m2 = pair_m2(x.et, y.et, int(deta), int(dphi));
      if (m2 < m2_min || m2 > m2_max) return false;
    }
    return true;
  };

  for (int i = 0; i < 4; ++i) {
    PairObject x = pair_object(l, a.list, i);
    if (!x.valid) continue;
    for (int k = 0; k < 4; ++k) {
      if (a.list == b.list && k <= i) continue;
      PairObject y = pair_object(l, b.list, k);
      if (!y.valid) continue;
      bool legs = passes(x, a) && passes(y, b);
      if (a.list == b.list) legs = legs || (passes(y, a) && passes(x, b));
      if (legs && windows(x, y)) return true;
    }
  }
  return false;
}

std::bitset<kNumConds> conditions(const std::array<CondWord, kNumConds>& table, const Lists& lists) {
  std::bitset<kNumConds> b;
  for (int i = 0; i < kNumConds; ++i) b[i] = condition(table[i], lists);
  return b;
}

bool algorithm(const AlgoConfig& a, const std::bitset<kNumConds>& cond) {
  uint32_t idx = 0;
  for (int k = 0; k < 4; ++k) idx |= uint32_t(cond[a.cond[k] & 127]) << k;
  idx |= uint32_t(cond[a.veto & 127]) << 4;
  return (a.truth >> idx) & 1;
}

bool prescale(uint32_t& acc, uint32_t factor) {
  factor &= 0xFFFFFF;
  if (factor == 0) return false;
  if (factor < 256) factor = 256;
  acc += 256;
  if (acc >= factor) {
    acc -= factor;
    return true;
  }
  return false;
}

// boosted trees

Features bdt_features(const Lists& l) {
  Features x{};
  auto put = [&](int list, int entry, bool valid, uint32_t q0, uint32_t q1, uint32_t q2) {
    if (!valid) return;
    int f = 12 * list + 3 * entry;
    x[f] = uint16_t(q0);
    x[f + 1] = uint16_t(q1);
    x[f + 2] = uint16_t(q2);
  };
  // the fields as the record carries them
  for (int e = 0; e < kFeatureEntries; ++e) {
    const EgCand& g = l.eg[e];
    put(0, e, g.valid, g.et & 0xFFF, g.eta & 31, g.phi & 63);
    const Jet& j = l.jet[e];
    put(1, e, j.valid, j.et & 0xFFFF, j.eta & 15, j.phi & 31);
    const Muon& m = l.mu[e];
    put(2, e, m.valid, m.pt & 0x1FF, m.eta & 0x7F, m.phi);
    const Tau& t = l.tau[e];
    put(3, e, t.valid, t.et & 0x3FFF, t.eta & 15, t.phi & 31);
  }
  return x;
}

int bdt_leaf(const Tree& tree, const Features& x) {
  int n = 0, k = 0;
  for (int level = 0; level < kTreeDepth; ++level) {
    const TreeNode& node = tree.node[n];
    int d = x[node.feature & 63] >= node.thr ? 1 : 0;
    k = 2 * k + d;
    n = 2 * n + 1 + d;
  }
  return k;
}

std::array<uint8_t, kTrees> bdt_leaves(const Forest& trees, const Features& x) {
  std::array<uint8_t, kTrees> k{};
  for (int t = 0; t < kTrees; ++t) k[t] = uint8_t(bdt_leaf(trees[t], x));
  return k;
}

int16_t bdt_score(const Forest& trees, const Features& x) {
  int sum = 0;
  for (const Tree& tree : trees) {
    int v = tree.leaf[bdt_leaf(tree, x)] & 0xFFF;
    sum += v >= 0x800 ? v - 0x1000 : v;
  }
  return int16_t(sum);
}

// lane words

uint16_t crc16_bits(const std::vector<bool>& bits, uint16_t init) {
  uint16_t crc = init;
  for (bool b : bits) {
    bool top = ((crc >> 15) & 1) ^ b;
    crc = uint16_t(crc << 1);
    if (top) crc ^= 0x1021;
  }
  return crc;
}

uint16_t crc16(const uint8_t* data, size_t len, uint16_t init) {
  std::vector<bool> bits;
  for (size_t i = 0; i < len; ++i)
    for (int b = 7; b >= 0; --b) bits.push_back((data[i] >> b) & 1);
  return crc16_bits(bits, init);
}

uint32_t frame_side(const std::array<uint64_t, kRows>& words) {
  uint32_t s = 0;
  for (int k = 0; k < kRows; ++k)
    for (int j = 0; j < 3; ++j)
      if ((words[k] >> (32 + j)) & 1) s |= 1u << (3 * k + j);
  return s;
}

uint16_t frame_crc(const std::array<uint64_t, kRows>& words) {
  std::vector<bool> bits;
  bits.reserve(350);
  for (int k = 0; k < kRows; ++k) {
    uint64_t w = words[k] & 0x7FFFFFFFFull;
    for (int j = 0; j < 3; ++j)
      if (3 * k + j >= 14) w &= ~(1ull << (32 + j));
    for (int b = 34; b >= 0; --b) bits.push_back((w >> b) & 1);
  }
  return crc16_bits(bits);
}

std::array<uint64_t, kRows> make_frame(const std::array<uint32_t, kRows>& payload, uint16_t xnum) {
  uint32_t side = 1u | (uint32_t(xnum & 0xFFF) << 1);
  auto place = [](std::array<uint64_t, kRows>& w, uint32_t s) {
    for (int k = 0; k < kRows; ++k) {
      w[k] &= 0xFFFFFFFFull;
      for (int j = 0; j < 3; ++j)
        if ((s >> (3 * k + j)) & 1) w[k] |= 1ull << (32 + j);
    }
  };
  std::array<uint64_t, kRows> w{};
  for (int k = 0; k < kRows; ++k) w[k] = payload[k];
  place(w, side);
  side |= uint32_t(frame_crc(w)) << 14;
  place(w, side);
  return w;
}

}  // namespace calc
}  // namespace eul
