#include "ref.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "eul_regs.h"

namespace tb {

BankCfg::BankCfg() {
  for (auto& r : regs) r = 0;
  regs[EUL_BANK_CAL_OCC_THR / 4] = EUL_RST_CAL_OCC_THR;
  for (unsigned r = 0; r < EUL_NUM_RINGS; ++r) regs[EUL_BANK_CAL_GAIN(r) / 4] = EUL_RST_CAL_GAIN;
  regs[EUL_BANK_EGC_SEED_THR / 4] = EUL_RST_EGC_SEED_THR;
  regs[EUL_BANK_EGC_CUTS / 4] = EUL_RST_EGC_CUTS;
  regs[EUL_BANK_JET_THR / 4] = EUL_RST_JET_THR;
  regs[EUL_BANK_SUM_HT_JET_THR / 4] = EUL_RST_SUM_HT_JET_THR;
  for (unsigned t = 0; t < EUL_NUM_SUM_THR; ++t) {
    regs[EUL_BANK_SUM_ET_THR(t) / 4] = EUL_RST_SUM_ET_THR;
    regs[EUL_BANK_SUM_HT_THR(t) / 4] = EUL_RST_SUM_HT_THR;
    regs[EUL_BANK_SUM_MET2_THR(t) / 4] = EUL_RST_SUM_MET2_THR;
    regs[EUL_BANK_SUM_MHT2_THR(t) / 4] = EUL_RST_SUM_MHT2_THR;
  }
  regs[EUL_BANK_TRK_WINDOW / 4] = EUL_RST_TRK_WINDOW;
  regs[EUL_BANK_TRK_RATIO / 4] = EUL_RST_TRK_RATIO;
  regs[EUL_BANK_TRK_VTX / 4] = EUL_RST_TRK_VTX;
  regs[EUL_BANK_TRK_ISO / 4] = EUL_RST_TRK_ISO;
  for (unsigned t = 0; t < EUL_NUM_MUO_PT_THR; ++t) regs[EUL_BANK_MUO_PT_THR(t) / 4] = EUL_RST_MUO_PT_THR;
  regs[EUL_BANK_MUO_DUP / 4] = EUL_RST_MUO_DUP;
  regs[EUL_BANK_MUO_ISO_THR / 4] = EUL_RST_MUO_ISO_THR;
  regs[EUL_BANK_TAU_SEED_THR / 4] = EUL_RST_TAU_SEED_THR;
  regs[EUL_BANK_TAU_ISO_FRAC / 4] = EUL_RST_TAU_ISO_FRAC;
  decode();
}

void BankCfg::decode() {
  tau.seed_thr = static_cast<uint16_t>(reg(EUL_BANK_TAU_SEED_THR) & EUL_TAU_SEED_THR_MASK);
  tau.iso_frac = static_cast<uint8_t>(reg(EUL_BANK_TAU_ISO_FRAC) & EUL_TAU_ISO_FRAC_MASK);
}

bool BankCfg::masked(int ring, int col) const {
  int row = ring / 2, p = ring % 2, q = col / 8, i = col % 8;
  uint32_t word = cal_mask[EUL_CAL_MASK_INDEX(row, q)];
  return ((word >> EUL_CAL_MASK_DEAD_BIT(i, p)) & 1u) || ((word >> EUL_CAL_MASK_HOT_BIT(i, p)) & 1u);
}

unsigned BankCfg::occ_thr() const { return reg(EUL_BANK_CAL_OCC_THR) & EUL_CAL_OCC_THR_MASK; }
unsigned BankCfg::gain_em(int ring) const { return reg(EUL_BANK_CAL_GAIN(ring)) & EUL_CAL_GAIN_EM_MASK; }
unsigned BankCfg::gain_had(int ring) const {
  return (reg(EUL_BANK_CAL_GAIN(ring)) & EUL_CAL_GAIN_HAD_MASK) >> EUL_CAL_GAIN_HAD_SHIFT;
}
unsigned BankCfg::pu_em(int ring, int bin) const {
  return cal_pu[EUL_CAL_PU_INDEX(ring, bin)] & EUL_CAL_PU_EM_MASK;
}
unsigned BankCfg::pu_had(int ring, int bin) const {
  return (cal_pu[EUL_CAL_PU_INDEX(ring, bin)] & EUL_CAL_PU_HAD_MASK) >> EUL_CAL_PU_HAD_SHIFT;
}
unsigned BankCfg::seed_thr() const { return reg(EUL_BANK_EGC_SEED_THR) & EUL_EGC_SEED_THR_MASK; }
unsigned BankCfg::had_frac() const { return reg(EUL_BANK_EGC_CUTS) & EUL_EGC_CUTS_HAD_FRAC_MASK; }
unsigned BankCfg::iso_frac() const {
  return (reg(EUL_BANK_EGC_CUTS) & EUL_EGC_CUTS_ISO_FRAC_MASK) >> EUL_EGC_CUTS_ISO_FRAC_SHIFT;
}
unsigned BankCfg::jet_thr() const { return reg(EUL_BANK_JET_THR) & EUL_JET_THR_MASK; }
unsigned BankCfg::density(int bin) const {
  return (reg(EUL_BANK_JET_PU_DENSITY(bin / 4)) >> EUL_JET_PU_DENSITY_BIN_SHIFT(bin % 4)) & 0xFFu;
}
unsigned BankCfg::rule_window(int rule) const {
  return reg(EUL_BANK_TCS_RULE(rule)) & EUL_TCS_RULE_WINDOW_MASK;
}
unsigned BankCfg::rule_count(int rule) const {
  return (reg(EUL_BANK_TCS_RULE(rule)) & EUL_TCS_RULE_COUNT_MASK) >> EUL_TCS_RULE_COUNT_SHIFT;
}

TrackSettings BankCfg::trk() const {
  auto get = [&](uint32_t offset, uint32_t mask, unsigned shift) { return (reg(offset) & mask) >> shift; };
  TrackSettings c;
  c.deta = get(EUL_BANK_TRK_WINDOW, EUL_TRK_WINDOW_DETA_MASK, EUL_TRK_WINDOW_DETA_SHIFT);
  c.dphi = get(EUL_BANK_TRK_WINDOW, EUL_TRK_WINDOW_DPHI_MASK, EUL_TRK_WINDOW_DPHI_SHIFT);
  c.qmin = get(EUL_BANK_TRK_WINDOW, EUL_TRK_WINDOW_QMIN_MASK, EUL_TRK_WINDOW_QMIN_SHIFT);
  c.ratio_lo = get(EUL_BANK_TRK_RATIO, EUL_TRK_RATIO_LO_MASK, EUL_TRK_RATIO_LO_SHIFT);
  c.ratio_hi = get(EUL_BANK_TRK_RATIO, EUL_TRK_RATIO_HI_MASK, EUL_TRK_RATIO_HI_SHIFT);
  c.vtx_pt_max = get(EUL_BANK_TRK_VTX, EUL_TRK_VTX_PT_MAX_MASK, EUL_TRK_VTX_PT_MAX_SHIFT);
  c.vtx_qmin = get(EUL_BANK_TRK_VTX, EUL_TRK_VTX_QMIN_MASK, EUL_TRK_VTX_QMIN_SHIFT);
  c.vtx_dz = get(EUL_BANK_TRK_VTX, EUL_TRK_VTX_DZ_MASK, EUL_TRK_VTX_DZ_SHIFT);
  c.assoc_match = (reg(EUL_BANK_TRK_VTX) & EUL_TRK_VTX_ASSOC_MATCH) != 0;
  c.assoc_iso = (reg(EUL_BANK_TRK_VTX) & EUL_TRK_VTX_ASSOC_ISO) != 0;
  c.iso_deta = get(EUL_BANK_TRK_ISO, EUL_TRK_ISO_DETA_MASK, EUL_TRK_ISO_DETA_SHIFT);
  c.iso_dphi = get(EUL_BANK_TRK_ISO, EUL_TRK_ISO_DPHI_MASK, EUL_TRK_ISO_DPHI_SHIFT);
  c.iso_qmin = get(EUL_BANK_TRK_ISO, EUL_TRK_ISO_QMIN_MASK, EUL_TRK_ISO_QMIN_SHIFT);
  c.iso_frac = get(EUL_BANK_TRK_ISO, EUL_TRK_ISO_FRAC_MASK, EUL_TRK_ISO_FRAC_SHIFT);
  return c;
}

Towers make_towers(const Event& event, const BankCfg& cfg, const std::array<bool, kCalLanes>& column_on) {
  Towers t{};
  int em_raw[kRings][kColumns], had_raw[kRings][kColumns];
  for (int r = 0; r < kRings; ++r) {
    t.occ[r] = 0;
    for (int c = 0; c < kColumns; ++c) {
      unsigned em_code = column_on[c] ? event.em[r][c] : 0;
      unsigned had_code = column_on[c] ? event.had[r][c] : 0;
      bool off = cfg.masked(r, c);
      em_raw[r][c] = off ? 0 : static_cast<int>(std::min(decode(em_code) * cfg.gain_em(r) / 64, 1023u));
      had_raw[r][c] = off ? 0 : static_cast<int>(std::min(decode(had_code) * cfg.gain_had(r) / 64, 1023u));
      if (!off && std::max(em_code, had_code) > cfg.occ_thr()) ++t.occ[r];
    }
  }
  for (int r = 0; r < kRings; ++r) {
    int bin = std::min(t.occ[r] / 4, 15);
    for (int c = 0; c < kColumns; ++c) {
      t.e[r][c] = std::max(em_raw[r][c] - static_cast<int>(cfg.pu_em(r, bin)), 0);
      t.h[r][c] = std::max(had_raw[r][c] - static_cast<int>(cfg.pu_had(r, bin)), 0);
    }
  }
  return t;
}

namespace {

int at(const int grid[kRings][kColumns], int r, int c) {
  if (r < 0 || r >= kRings) return 0;
  return grid[r][((c % kColumns) + kColumns) % kColumns];
}

}  // namespace

std::vector<EgObject> brute_egamma(const Towers& t, const BankCfg& cfg) {
  std::vector<EgObject> out;
  for (int r = 0; r < kRings; ++r)
    for (int c = 0; c < kColumns; ++c) {
      int e = t.e[r][c];
      if (e <= static_cast<int>(cfg.seed_thr())) continue;
      if (!(e > at(t.e, r - 1, c - 1) && e > at(t.e, r - 1, c) && e > at(t.e, r - 1, c + 1) &&
            e > at(t.e, r, c - 1)))
        continue;
      if (!(e >= at(t.e, r, c + 1) && e >= at(t.e, r + 1, c - 1) && e >= at(t.e, r + 1, c) &&
            e >= at(t.e, r + 1, c + 1)))
        continue;

      const int corner[4][2] = {{r, c}, {r, c - 1}, {r - 1, c}, {r - 1, c - 1}};
      int best = 0, best_sum = -1;
      for (int q = 0; q < 4; ++q) {
        int sum = 0;
        for (int dr = 0; dr < 2; ++dr)
          for (int dc = 0; dc < 2; ++dc) sum += at(t.e, corner[q][0] + dr, corner[q][1] + dc);
        if (sum > best_sum) best_sum = sum, best = q;
      }
      int big_e = best_sum, big_h = 0, core = 0;
      for (int dr = 0; dr < 2; ++dr)
        for (int dc = 0; dc < 2; ++dc) {
          int rr = corner[best][0] + dr, cc = corner[best][1] + dc;
          big_h += at(t.h, rr, cc);
          core += at(t.e, rr, cc) + at(t.h, rr, cc);
        }
      int ring_sum = 0;
      for (int dr = -2; dr <= 2; ++dr)
        for (int dc = -2; dc <= 2; ++dc) ring_sum += at(t.e, r + dr, c + dc) + at(t.h, r + dr, c + dc);
      int iso = ring_sum - core;
      int64_t cut_e = static_cast<int64_t>(big_e);
      if (64 * static_cast<int64_t>(big_h) > cfg.had_frac() * cut_e) continue;
      if (64 * static_cast<int64_t>(iso) > cfg.iso_frac() * cut_e) continue;
      out.push_back({r, c, static_cast<unsigned>(big_e) & 0xFFF});
    }
  return out;
}

namespace {

// super-tower grid of the brute-force searches, 0 outside rows 0 to 9, columns modulo 32
class BruteGrid {
 public:
  explicit BruteGrid(const Towers& t) {
    for (int i = 0; i < 10; ++i)
      for (int j = 0; j < 32; ++j) {
        int sum = 0;
        for (int dr = 0; dr < 2; ++dr)
          for (int dc = 0; dc < 2; ++dc) sum += t.e[2 * i + dr][2 * j + dc] + t.h[2 * i + dr][2 * j + dc];
        st_[i][j] = sum;
      }
  }
  int operator()(int i, int j) const { return (i < 0 || i > 9) ? 0 : st_[i][((j % 32) + 32) % 32]; }

 private:
  int st_[10][32];
};

}  // namespace

std::vector<JetObject> brute_jets(const Towers& t, const BankCfg& cfg) {
  BruteGrid st_at(t);
  auto central = [&](int i, int j) {
    return st_at(i - 1, j) + st_at(i - 1, j + 1) + st_at(i, j) + st_at(i, j + 1);
  };

  std::vector<JetObject> out;
  for (int i = 0; i < 10; ++i)
    for (int j = 0; j < 32; ++j) {
      int c = central(i, j);
      if (c <= 0) continue;
      bool max = true;
      const int earlier[4][2] = {{i - 1, j - 1}, {i - 1, j}, {i - 1, j + 1}, {i, j - 1}};
      const int later[4][2] = {{i, j + 1}, {i + 1, j - 1}, {i + 1, j}, {i + 1, j + 1}};
      for (auto& n : earlier)
        if (n[0] >= 0 && n[0] <= 9 && !(c > central(n[0], n[1]))) max = false;
      for (auto& n : later)
        if (n[0] >= 0 && n[0] <= 9 && !(c >= central(n[0], n[1]))) max = false;
      if (!max) continue;

      int w = 0, rows = 0, occupancy = 0;
      for (int a = i - 2; a <= i + 1; ++a) {
        if (a < 0 || a > 9) continue;
        ++rows;
        occupancy += t.occ[2 * a] + t.occ[2 * a + 1];
        for (int b = j - 1; b <= j + 2; ++b) w += st_at(a, b);
      }
      int area = 16 * rows;
      int bin = std::min(occupancy / 32, 15);
      int pu = area * static_cast<int>(cfg.density(bin)) / 16;
      int et = std::min(std::max(w - pu, 0), 65535);
      if (et >= static_cast<int>(cfg.jet_thr())) out.push_back({i, j, static_cast<unsigned>(et)});
    }
  return out;
}

std::vector<TauObject> brute_taus(const Towers& t, const BankCfg& cfg) {
  BruteGrid st_at(t);

  std::vector<TauObject> out;
  for (int i = 0; i < 10; ++i)
    for (int j = 0; j < 32; ++j) {
      int s = st_at(i, j);
      if (s <= static_cast<int>(cfg.tau.seed_thr)) continue;
      // neighbours off the grid read 0 and are still compared
      if (!(s > st_at(i - 1, j - 1) && s > st_at(i - 1, j) && s > st_at(i - 1, j + 1) && s > st_at(i, j - 1)))
        continue;
      if (!(s >= st_at(i, j + 1) && s >= st_at(i + 1, j - 1) && s >= st_at(i + 1, j) && s >= st_at(i + 1, j + 1)))
        continue;

      int edge = std::max(std::max(st_at(i - 1, j), st_at(i, j - 1)), std::max(st_at(i, j + 1), st_at(i + 1, j)));
      int et = s + edge;
      int square = 0;
      for (int a = i - 1; a <= i + 1; ++a)
        for (int b = j - 1; b <= j + 1; ++b) square += st_at(a, b);
      int64_t iso = square - et;
      bool isolated = 64 * iso <= static_cast<int64_t>(cfg.tau.iso_frac) * et;
      out.push_back({i, j, static_cast<unsigned>(et), isolated});
    }
  return out;
}

Tracks tracks_seen(const Event& event, const std::bitset<kLanes>& taking_part) {
  Tracks tracks = event.tracks;
  for (int i = 0; i < kTracks; ++i)
    if (!taking_part[kFirstTrackLane + i / kFrameWords]) tracks[i] = Track{};
  return tracks;
}

uint32_t TrackSettings::window_word() const {
  return (deta << EUL_TRK_WINDOW_DETA_SHIFT) | (dphi << EUL_TRK_WINDOW_DPHI_SHIFT) |
         (qmin << EUL_TRK_WINDOW_QMIN_SHIFT);
}

uint32_t TrackSettings::ratio_word() const { return (ratio_lo << EUL_TRK_RATIO_LO_SHIFT) | (ratio_hi << EUL_TRK_RATIO_HI_SHIFT); }

uint32_t TrackSettings::vtx_word() const {
  return (vtx_pt_max << EUL_TRK_VTX_PT_MAX_SHIFT) | (vtx_qmin << EUL_TRK_VTX_QMIN_SHIFT) |
         (vtx_dz << EUL_TRK_VTX_DZ_SHIFT) | (assoc_match ? EUL_TRK_VTX_ASSOC_MATCH : 0u) |
         (assoc_iso ? EUL_TRK_VTX_ASSOC_ISO : 0u);
}

uint32_t TrackSettings::iso_word() const {
  return (iso_deta << EUL_TRK_ISO_DETA_SHIFT) | (iso_dphi << EUL_TRK_ISO_DPHI_SHIFT) |
         (iso_qmin << EUL_TRK_ISO_QMIN_SHIFT) | (iso_frac << EUL_TRK_ISO_FRAC_SHIFT);
}

ZVertex find_vertex(const Tracks& tracks, const TrackSettings& cfg) {
  std::array<uint64_t, 34> h{};   // bins -1 to 32
  for (const Track& t : tracks)
    if (t.valid && t.quality >= cfg.vtx_qmin) h[t.bin() + 1] += std::min(t.pt(), cfg.vtx_pt_max);
  ZVertex v;
  uint64_t best = 0;
  for (unsigned m = 0; m < 32; ++m) {
    uint64_t w = h[m] + h[m + 1] + h[m + 2];
    if (w > best) best = w, v.bin = m;
  }
  v.found = best > 0;
  return v;
}

bool is_associated(const Track& t, const ZVertex& v, const TrackSettings& cfg) {
  return v.found && static_cast<unsigned>(std::abs(static_cast<int>(t.bin()) - static_cast<int>(v.bin))) <= cfg.vtx_dz;
}

namespace {

unsigned phi_gap(unsigned phi, unsigned centre) {
  unsigned up = (phi - centre) & 0xFFu, down = (centre - phi) & 0xFFu;
  return std::min(up, down);
}

}  // namespace

EgTrackMatch match_tracks(bool valid, int ring, int col, unsigned et, const Tracks& tracks, const ZVertex& vertex,
                        const TrackSettings& cfg) {
  EgTrackMatch m;
  if (!valid) return m;
  const int eta_c = 4 * ring + 2;
  const unsigned phi_c = 4u * static_cast<unsigned>(col) + 2;
  auto near = [&](const Track& t, unsigned deta, unsigned dphi) {
    return static_cast<unsigned>(std::abs(static_cast<int>(t.eta) - eta_c)) <= deta &&
           phi_gap(t.phi, phi_c) <= dphi;
  };

  std::array<bool, kTracks> in_iso{};
  uint64_t total = 0;
  for (int i = 0; i < kTracks; ++i) {
    const Track& t = tracks[i];
    in_iso[i] = t.valid && t.quality >= cfg.iso_qmin && near(t, cfg.iso_deta, cfg.iso_dphi) &&
                (!cfg.assoc_iso || is_associated(t, vertex, cfg));
    if (in_iso[i]) total += t.pt();
  }

  // best: largest pT, and among equals one of the isolation set
  for (int i = 0; i < kTracks; ++i) {
    const Track& t = tracks[i];
    if (!t.valid || t.quality < cfg.qmin || !near(t, cfg.deta, cfg.dphi)) continue;
    if (cfg.assoc_match && !is_associated(t, vertex, cfg)) continue;
    if (m.best < 0 || t.pt() > tracks[m.best].pt() || (t.pt() == tracks[m.best].pt() && in_iso[i] && !in_iso[m.best]))
      m.best = i;
  }

  if (m.best >= 0) {
    uint64_t pt16 = 16ull * tracks[m.best].pt();
    m.cat = pt16 >= uint64_t(cfg.ratio_lo) * et && pt16 <= uint64_t(cfg.ratio_hi) * et ? 1 : 2;
  }
  m.iso_total = static_cast<unsigned>(std::min<uint64_t>(total, 32767));
  uint64_t s = m.iso_total - (m.best >= 0 && in_iso[m.best] ? tracks[m.best].pt() : 0);
  m.trk_iso = 64 * s <= uint64_t(cfg.iso_frac) * et;
  return m;
}

ExactSums exact_sums(const Towers& t) {
  ExactSums s;
  for (int c = 0; c < kColumns; ++c) {
    uint64_t column = 0;
    for (int r = 0; r < kRings; ++r) column += t.e[r][c] + t.h[r][c];
    double angle = (c + 0.5) * 2.0 * M_PI / 64.0;
    s.ex += column * std::cos(angle);
    s.ey += column * std::sin(angle);
    s.et += column;
  }
  return s;
}

}  // namespace tb
