#include "tests_bdt.h"

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <numeric>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "bdt_tables.h"
#include "eul_regs.h"
#include "ref.h"
#include "stim.h"

namespace tb {

namespace {

constexpr int kSpacing = 4;
constexpr int kAlgoBits = 64;
constexpr unsigned kSplitMax = 2888;
const int kMuonSlots[4] = {0, 1, 8, 9};   // lanes 0 and 2 are not neighbours, so none is a duplicate
const int kMuonPosition[8] = {25, 26, 28, 29, 31, 32, 34, 35};   // eta and phi of muon entries 0 to 3

std::string feature_name(int f) {
  static const char* const lists[4] = {"e/gamma", "jet", "muon", "tau"};
  static const char* const fields[4][3] = {
      {"ET", "ring", "column"}, {"ET", "eta", "phi"}, {"pT", "eta", "phi"}, {"ET", "row", "column"}};
  if (f >= kBdtListFeatures) return "feature " + std::to_string(f);
  return std::string(lists[f / 12]) + " " + std::to_string((f % 12) / 3) + " " + fields[f / 12][f % 3] +
         " (feature " + std::to_string(f) + ")";
}

unsigned feature_max(int f) {
  static const unsigned max[4][3] = {{4095, 19, 63}, {65535, 9, 31}, {511, 127, 255}, {16383, 9, 31}};
  return f < kBdtListFeatures ? max[f / 12][f % 3] : 0;
}

// harness reference of the four sorted lists

struct Reference {
  BdtFeatures x{};
  std::array<std::array<bool, 4>, 4> valid{};   // [list][entry]
  uint64_t et = 0;
  int muons = 0;   // valid entries of the sorted muon list

  bool entry_valid(int f) const { return f < kBdtListFeatures && valid[f / 12][(f % 12) / 3]; }
};

// valid muons after duplicate removal, by candidate index
std::vector<int> muon_list(const Event& ev, const Xing& hx) {
  const BankCfg& cfg = *hx.cfg;
  uint32_t dup = cfg.reg(EUL_BANK_MUO_DUP);
  unsigned dup_deta = dup & 0x7Fu, dup_dphi = (dup >> 8) & 0xFFu;
  std::array<bool, kMuons> valid{};
  std::array<unsigned, kMuons> code{};
  for (int i = 0; i < kMuons; ++i) {
    valid[i] = ev.muons[i].valid && hx.parts[kFirstMuonLane + i / 4];
    for (int t = 0; t < 4; ++t)
      if (ev.muons[i].pt >= (cfg.reg(EUL_BANK_MUO_PT_THR(t)) & 0x1FFu)) ++code[i];
  }
  std::vector<int> out;
  for (int i = 0; i < kMuons; ++i) {
    if (!valid[i]) continue;
    int lane = i / 4;
    bool duplicate = false;
    for (int j = 0; j < kMuons; ++j) {
      int other = j / 4;
      bool before = other == (lane + 3) % 4, after = other == (lane + 1) % 4;
      if (!valid[j] || !(before || after)) continue;
      const Muon &x = ev.muons[i], &y = ev.muons[j];
      unsigned deta = x.eta > y.eta ? x.eta - y.eta : y.eta - x.eta;
      unsigned dphi = std::min((x.phi - y.phi) & 0xFFu, (y.phi - x.phi) & 0xFFu);
      if (deta <= dup_deta && dphi <= dup_dphi && (code[j] > code[i] || (code[j] == code[i] && before)))
        duplicate = true;
    }
    if (!duplicate) out.push_back(i);
  }
  std::stable_sort(out.begin(), out.end(), [&](int a, int b) { return ev.muons[a].pt > ev.muons[b].pt; });
  return out;
}

Reference reference(const Event& ev, const Xing& hx) {
  const BankCfg& cfg = *hx.cfg;
  std::array<bool, kCalLanes> on{};
  for (int c = 0; c < kCalLanes; ++c) on[c] = hx.parts[c];
  Towers towers = make_towers(ev, cfg, on);

  Reference ref;
  for (int r = 0; r < kRings; ++r)
    for (int c = 0; c < kColumns; ++c) ref.et += static_cast<uint64_t>(towers.e[r][c] + towers.h[r][c]);
  auto put = [&](int list, int entry, unsigned q0, unsigned q1, unsigned q2) {
    ref.valid[list][entry] = true;
    ref.x[bdt_feature(list, entry, 0)] = static_cast<uint16_t>(q0);
    ref.x[bdt_feature(list, entry, 1)] = static_cast<uint16_t>(q1);
    ref.x[bdt_feature(list, entry, 2)] = static_cast<uint16_t>(q2);
  };

  // input order is row, then slot; the searches give ring by ring for e/gamma
  std::vector<EgObject> eg = brute_egamma(towers, cfg);
  std::stable_sort(eg.begin(), eg.end(), [](const EgObject& a, const EgObject& b) {
    return std::make_pair(a.ring / 2, a.col / 2) < std::make_pair(b.ring / 2, b.col / 2);
  });
  std::stable_sort(eg.begin(), eg.end(), [](const EgObject& a, const EgObject& b) { return a.et > b.et; });
  for (int e = 0; e < 4 && e < static_cast<int>(eg.size()); ++e) put(0, e, eg[e].et & 0xFFFu, eg[e].ring, eg[e].col);

  std::vector<JetObject> jets = brute_jets(towers, cfg);
  std::stable_sort(jets.begin(), jets.end(), [](const JetObject& a, const JetObject& b) { return a.et > b.et; });
  for (int e = 0; e < 4 && e < static_cast<int>(jets.size()); ++e)
    put(1, e, jets[e].et & 0xFFFFu, jets[e].eta, jets[e].phi);

  std::vector<int> mu = muon_list(ev, hx);
  ref.muons = static_cast<int>(std::min<size_t>(mu.size(), 8));
  for (int e = 0; e < 4 && e < static_cast<int>(mu.size()); ++e) {
    const Muon& m = ev.muons[mu[e]];
    put(2, e, m.pt & 0x1FFu, m.eta & 0x7Fu, m.phi & 0xFFu);
  }

  std::vector<TauObject> taus = brute_taus(towers, cfg);
  std::stable_sort(taus.begin(), taus.end(), [](const TauObject& a, const TauObject& b) { return a.et > b.et; });
  for (int e = 0; e < 4 && e < static_cast<int>(taus.size()); ++e)
    put(3, e, taus[e].et & 0x3FFFu, taus[e].row, taus[e].col);
  return ref;
}

// objects with exact features

unsigned code_of(unsigned et) {
  unsigned code = et < 64 ? et : encode(et);
  if (decode(code) != et) throw std::logic_error("tower ET " + std::to_string(et) + " has no code");
  return code;
}

unsigned decoded_floor(unsigned et) {
  unsigned code = encode(et);
  while (decode(code) > et) --code;
  return decode(code);
}

// four decodable tower values, the first the largest, that add up to sum
std::array<unsigned, 4> split4(unsigned sum) {
  if (sum > kSplitMax) throw std::logic_error("deposit of " + std::to_string(sum) + " too large to split");
  if (sum <= 252) {
    std::array<unsigned, 4> v{};
    for (unsigned i = 0; i < 4; ++i) v[i] = sum / 4 + (i < sum % 4 ? 1 : 0);
    return v;
  }
  // three equal towers and a fine one below 64
  unsigned v = decoded_floor((sum - 32) / 3);
  return {v, v, v, sum - 3 * v};
}

// seed at (ring, col) with the cluster of the 2x2 towers to its later side; ring 18 at most
void put_egamma(Event& ev, int ring, int col, unsigned et) {
  std::array<unsigned, 4> v{};
  if (et <= 63)
    v = {et, 0, 0, 0};
  else if (et <= 126)
    v = {(et + 1) / 2, et / 2, 0, 0};
  else
    v = split4(et);
  const int at[4][2] = {{0, 0}, {0, 1}, {1, 0}, {1, 1}};
  for (int q = 0; q < 4; ++q) {
    int r = ring + at[q][0], c = (col + at[q][1]) % kColumns;
    ev.em[r][c] = static_cast<uint8_t>(code_of(v[q]));
    ev.had[r][c] = 0;
  }
}

// super-tower of HAD only, so no e/gamma seed
void put_st(Event& ev, int row, int stcol, unsigned et) {
  std::array<unsigned, 4> v = split4(et);
  stcol = (stcol % kStColumns + kStColumns) % kStColumns;
  for (int q = 0; q < 4; ++q) {
    int r = 2 * row + q / 2, c = 2 * stcol + q % 2;
    ev.em[r][c] = 0;
    ev.had[r][c] = static_cast<uint8_t>(code_of(v[q]));
  }
}

// the super-towers of the central sum of position (i, j), so the window holds exactly et
void put_jet(Event& ev, int i, int j, unsigned et) {
  std::vector<std::pair<int, int>> parts;
  for (int a = i - 1; a <= i; ++a)
    if (a >= 0 && a < kStRows)
      for (int b = j; b <= j + 1; ++b) parts.push_back({a, b});
  unsigned n = static_cast<unsigned>(parts.size());
  for (unsigned k = 0; k < n; ++k) put_st(ev, parts[k].first, parts[k].second, et / n + (k < et % n ? 1 : 0));
}

// seed super-tower with its right neighbour as the largest edge neighbour
void put_tau(Event& ev, int row, int col, unsigned et) {
  if (et <= kSplitMax) {
    put_st(ev, row, col, et);
    return;
  }
  put_st(ev, row, col, (et + 1) / 2);
  put_st(ev, row, col + 1, et / 2);
}

// thresholds of the 48 list features and the places that keep the objects apart

struct Aim {
  std::array<int, kBdtListFeatures> thr{};
  std::array<int, 4> muon_slot{};
};

Aim draw_aim(Gen& g) {
  Aim a;
  // ET falls by at least 3 from entry to entry, so a step of one never reorders the list
  auto ladder = [&](int list, unsigned lo, unsigned hi, unsigned gap) {
    int v = static_cast<int>(g.uniform(lo, hi));
    for (int e = 3; e >= 0; --e) {
      a.thr[bdt_feature(list, e, 0)] = v;
      v += static_cast<int>(g.uniform(3, gap));
    }
  };
  ladder(0, 12, 600, 700);
  ladder(1, 20, 800, 1500);
  ladder(2, 2, 100, 130);
  ladder(3, 20, 800, 1500);

  auto order = [&]() {
    std::array<int, 4> p = {0, 1, 2, 3};
    std::shuffle(p.begin(), p.end(), g.rng());
    return p;
  };
  std::array<int, 4> eg = order(), jet = order(), tau = order(), mu = order();
  int eg_base = static_cast<int>(g.uniform(1, 14)), jet_base = static_cast<int>(g.uniform(1, 5)),
      tau_base = static_cast<int>(g.uniform(1, 5));
  for (int e = 0; e < 4; ++e) {
    a.thr[bdt_feature(0, e, 1)] = static_cast<int>(g.uniform(1, 17));
    a.thr[bdt_feature(0, e, 2)] = eg_base + 16 * eg[e];
    a.thr[bdt_feature(1, e, 1)] = static_cast<int>(g.uniform(1, 8));
    a.thr[bdt_feature(1, e, 2)] = jet_base + 8 * jet[e];
    a.thr[bdt_feature(2, e, 1)] = static_cast<int>(g.uniform(1, 126));
    a.thr[bdt_feature(2, e, 2)] = static_cast<int>(g.uniform(1, 254));
    a.thr[bdt_feature(3, e, 1)] = static_cast<int>(g.uniform(1, 8));
    a.thr[bdt_feature(3, e, 2)] = tau_base + 8 * tau[e];
    a.muon_slot[e] = kMuonSlots[mu[e]];
  }
  return a;
}

using Placed = std::array<int, kBdtListFeatures>;   // -1 where nothing was aimed

// entries 0 to count-1 of one list at thr + delta
void place_list(Event& ev, Gen& g, const Aim& a, int list, int count, const std::array<int, kBdtListFeatures>& delta,
                Placed& placed) {
  for (int e = 0; e < count; ++e) {
    int v[3];
    for (int q = 0; q < 3; ++q) {
      int f = bdt_feature(list, e, q);
      v[q] = a.thr[f] + delta[f];
      placed[f] = v[q];
    }
    switch (list) {
      case 0: put_egamma(ev, v[1], v[2], static_cast<unsigned>(v[0])); break;
      case 1: put_jet(ev, v[1], v[2], static_cast<unsigned>(v[0])); break;
      case 2:
        g.muon(ev, a.muon_slot[e], static_cast<unsigned>(v[1]), static_cast<unsigned>(v[2]),
               static_cast<unsigned>(v[0]), g.uniform(0, 15));
        break;
      default: put_tau(ev, v[1], v[2], static_cast<unsigned>(v[0])); break;
    }
  }
}

std::array<int, kBdtListFeatures> random_delta(Gen& g) {
  std::array<int, kBdtListFeatures> d{};
  for (int& x : d) x = static_cast<int>(g.uniform(0, 2)) - 1;
  return d;
}

// menu pieces

// condition 0 is true and drives algorithm 0 at prescale 1; rule 0 lets one accept through in four crossings,
// so a record (29 beats) always leaves before the next accept
void spaced_accepts(Env& env) {
  env.write_cond(0, 3);
  env.write_algo(0, {0, 0, 0, 0}, 127, kFirstOnly, 256);
  env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(0)), 4u | (1u << 16));
}

eul::calc::CondWord junk(Gen& g) {
  eul::calc::CondWord w{};
  for (auto& x : w) x = static_cast<uint32_t>(g.rng()());
  // reserved bits stay clear
  w[1] &= ~0x00C00000u;
  w[2] &= ~0xC0000000u;
  w[3] &= ~0xC0000000u;
  return w;
}

// conditions 1 to 63 on the score at the given thresholds, and algorithms on them
void score_conditions(Env& env, const std::vector<int>& thresholds) {
  for (int k = 1; k < kAlgoBits; ++k) env.write_cond(k, bdt_cond(thresholds[k - 1], junk(env.gen)));
}

void score_algorithms(Env& env, const std::vector<int>& thresholds) {
  score_conditions(env, thresholds);
  for (int k = 1; k < kAlgoBits; ++k) env.write_algo(k, {k, k, k, k}, 127, kFirstOnly, 256);
}

uint64_t score_bits(int32_t score, const std::vector<int>& thresholds) {
  uint64_t bits = 1;
  for (int k = 1; k < kAlgoBits; ++k)
    if (score >= thresholds[k - 1]) bits |= 1ull << k;
  return bits;
}

std::vector<int> even_thresholds(int lo, int hi) {
  std::vector<int> t;
  for (int k = 0; k < kAlgoBits - 1; ++k) t.push_back(lo + static_cast<int>((static_cast<int64_t>(hi - lo) * k) / (kAlgoBits - 2)));
  return t;
}

// per crossing score against the harness reference

struct Score {
  uint64_t index = 0;
  bool trig_en = false;
  int bank = 0;
  int32_t score = 0;
  Reference ref;
  std::array<int, kBdtTrees> leaf{};
  std::shared_ptr<const BdtTables> tables;
};

class Bench {
 public:
  explicit Bench(Env& env) : env_(env) {
    tables_[0] = tables_[1] = std::make_shared<const BdtTables>();
    env.generator = [this](Event& ev, uint64_t n) { generate(ev, n); };
    env.on_crossing = [this](const eul::CrossingResult& x, const Event* ev) { crossing(x, ev); };
    env.on_record = [this](const RecordBeats& r, uint64_t n) { record(r, n); };
  }

  std::function<void(Event&, uint64_t n, bool recorded)> place;
  // l1a_algo_o of a crossing with trigger-enable high, called in decision order
  std::function<uint64_t(const Score&, uint64_t n)> algo;
  std::function<void(const Score&, const RecordBeats&, uint64_t n)> recorded;
  std::function<void(const Score&, uint64_t n)> scored;

  const BdtTables& tables(int bank) const { return *tables_[bank]; }

  void load(const BdtTables& t) {
    int b = env_.shadow_bank();
    bdt_write_diff(env_, *tables_[b], t);
    tables_[b] = std::make_shared<const BdtTables>(t);
  }

  // words that reached the shadow bank by writes of the test's own
  void assume(const BdtTables& t) { tables_[env_.shadow_bank()] = std::make_shared<const BdtTables>(t); }

  // after the swap copy the shadow bank holds the active bank's tables
  void copied() {
    int active = 1 - env_.shadow_bank();
    tables_[1 - active] = tables_[active];
  }

  // swap at a marker of random phase; returns the grid index of the first crossing on the new bank
  uint64_t swap_request() {
    env_.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    uint64_t marker = env_.next_grid(env_.now() + 20, static_cast<int>(env_.gen.uniform(0, 9)));
    env_.orbit_pulse(marker, 1);
    swap_start_ = env_.next_grid(marker, 0);
    return env_.grid_index(swap_start_);
  }

  void swap_wait() {
    env_.run_to(swap_start_ + kLatency + 60);
    ApbResult status = env_.read(EUL_REG_STATUS);
    env_.expect(!status.err && !(status.rdata & EUL_STATUS_SWAP_PENDING), 0, "swap pending L + 60 after the marker", 0,
                status.rdata & EUL_STATUS_SWAP_PENDING);
    copied();
  }

  bool predicted(uint64_t n) const { return phase_ >= 0 && static_cast<int>(n % kSpacing) == phase_; }

  const Score* score(uint64_t n) const {
    auto it = scores_.find(n);
    return it == scores_.end() ? nullptr : &it->second;
  }

  void finish() {
    env_.finish();
    for (const SeenDecision& d : env_.decisions) {
      const Score* s = score(d.n);
      if (!s) {
        if (d.algo) ++unscored_;
        continue;
      }
      if (!algo) continue;
      uint64_t want = s->trig_en ? algo(*s, d.n) : 0;
      env_.expect(d.algo == want, s->index, "l1a_algo_o (reference score " + std::to_string(s->score) + ")", want,
                  d.algo);
      ++decisions_;
    }
    std::printf("%d crossings scored, %d without a reference, %d records, %d decisions checked\n",
                static_cast<int>(scores_.size()), skipped_, records_, decisions_);
    env_.expect(unscored_ == 0, 0, "decisions with algorithm bits and no reference score", 0, unscored_);
    if (algo) env_.expect(decisions_ >= 100, 0, "decisions checked against the reference score", 100, decisions_);
  }

  int records() const { return records_; }

 private:
  void generate(Event& ev, uint64_t n) {
    if (!env_.xings.empty() && env_.xings.back().n == n) tables_at_[n] = tables_[env_.xings.back().bank];
    if (place) place(ev, n, predicted(n));
  }

  void crossing(const eul::CrossingResult& x, const Event* ev) {
    uint64_t n = env_.grid_index(x.tag.start);
    auto t = tables_at_.find(n);
    const Xing* hx = env_.xing_by_index(x.tag.index);
    if (!ev || t == tables_at_.end() || !hx || !hx->parts_known) {
      ++skipped_;
      return;
    }
    Score s;
    s.index = x.tag.index;
    s.trig_en = x.tag.trig_en;
    s.bank = hx->bank;
    s.tables = t->second;
    s.ref = reference(*ev, *hx);
    BdtFeatures model = tb::bdt_features(x.lists);
    for (int f = 0; f < kBdtListFeatures; ++f)
      env_.expect(model[f] == s.ref.x[f], s.index, feature_name(f) + " (harness reference against model)",
                  s.ref.x[f], model[f]);
    s.leaf = bdt_leaves(*s.tables, s.ref.x);
    s.score = bdt_score(*s.tables, s.ref.x);
    scores_[n] = s;
    tables_at_.erase(tables_at_.begin(), t);
    if (scored) scored(scores_[n], n);
  }

  void record(const RecordBeats& r, uint64_t n) {
    if (phase_ < 0) phase_ = static_cast<int>(n % kSpacing);
    const Score* s = score(n);
    if (!s) {
      env_.error(0, "record of crossing " + std::to_string(n) + " with no reference score", 1, 0);
      return;
    }
    if (r.size() < 29) {
      env_.error(s->index, "record beats", 29, r.size());
      return;
    }
    uint64_t beat = r[r.size() - 1];
    uint64_t want = static_cast<uint16_t>(s->score);
    env_.expect(beat == want, s->index, "record beat 28 (reference score " + std::to_string(s->score) + ")", want, beat);
    BdtFeatures x = bdt_features(r.data(), static_cast<int>(r.size()));
    for (int f = 0; f < kBdtListFeatures; ++f)
      env_.expect(x[f] == s->ref.x[f], s->index, "record " + feature_name(f) + " (harness reference)", s->ref.x[f],
                  x[f]);
    ++records_;
    if (recorded) recorded(*s, r, n);
  }

  Env& env_;
  std::array<std::shared_ptr<const BdtTables>, 2> tables_;
  std::map<uint64_t, std::shared_ptr<const BdtTables>> tables_at_;
  std::map<uint64_t, Score> scores_;
  uint64_t swap_start_ = 0;
  int phase_ = -1;
  int skipped_ = 0, records_ = 0, decisions_ = 0, unscored_ = 0;
};

// placed features against the reference, which shows that the construction gave what it aimed at
void check_placed(Env& env, const Score& s, const Placed& placed) {
  for (int f = 0; f < kBdtListFeatures; ++f)
    if (placed[f] >= 0)
      env.expect(s.ref.x[f] == placed[f], s.index, "placed " + feature_name(f), placed[f], s.ref.x[f]);
}

int16_t leaf_value(Gen& g) { return static_cast<int16_t>(static_cast<int>(g.uniform(0, 4095)) - 2048); }

// n distinct leaf values
std::vector<int16_t> distinct_leaves(Gen& g, size_t n, const std::set<int>& avoid = {}) {
  std::set<int> used = avoid;
  std::vector<int16_t> v;
  while (v.size() < n) {
    int16_t x = leaf_value(g);
    if (used.insert(x).second) v.push_back(x);
  }
  return v;
}

// one-node tree whose unreachable leaves hold values of their own
BdtTree one_node(Gen& g, int feature, uint16_t threshold, int16_t below, int16_t above) {
  std::vector<int16_t> other = distinct_leaves(g, 1, {below, above});
  return bdt_one_node(feature, threshold, below, above, other[0]);
}

}  // namespace

// one-node trees on every list feature, each feature placed at its threshold and one either side
void test_bdt_features(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const Aim aim = draw_aim(g);
  std::array<int, 4> order = {0, 1, 2, 3};
  std::shuffle(order.begin(), order.end(), g.rng());

  // trees 0 to 11 weigh 1 to 1024 and -2048, so the score spells out their decisions
  auto tables_for = [&](int list) {
    BdtTables t;
    for (int q = 0; q < 12; ++q) {
      int f = 12 * list + q;
      t.tree[q] = one_node(g, f, static_cast<uint16_t>(aim.thr[f]), 0, static_cast<int16_t>(q < 11 ? 1 << q : -2048));
    }
    const int16_t weight[3] = {13, -29, 51};
    for (int k = 0; k < 3; ++k) {
      int f = 12 * ((list + 1 + k) % 4) + static_cast<int>(g.uniform(0, 11));
      t.tree[12 + k] = one_node(g, f, static_cast<uint16_t>(aim.thr[f]), 0, weight[k]);
    }
    t.tree[15] = one_node(g, static_cast<int>(g.uniform(48, 63)), static_cast<uint16_t>(g.uniform(1, 65535)), 0, 1000);
    return t;
  };
  const std::vector<int> thresholds = even_thresholds(-2200, 2200);

  std::vector<std::pair<uint64_t, int>> focus;   // first crossing and list under test
  std::map<uint64_t, Placed> placed_at;
  uint64_t cycle = 0;
  Bench bench(env);
  bench.place = [&](Event& ev, uint64_t n, bool predicted) {
    if (focus.empty()) return;
    int list = focus.front().second;
    for (auto& [from, l] : focus)
      if (n >= from) list = l;
    std::array<int, kBdtListFeatures> delta = random_delta(g);
    int count = g.chance(0.15) ? static_cast<int>(g.uniform(0, 3)) : 4;
    if (predicted) {
      // crossings that will be recorded step through -1, 0 and +1 on every feature
      for (int f = 0; f < kBdtListFeatures; ++f) delta[f] = static_cast<int>((cycle + f) % 3) - 1;
      count = cycle % 7 == 6 ? static_cast<int>(cycle / 7 % 4) : 4;
      ++cycle;
    }
    Placed placed;
    placed.fill(-1);
    int cal = list == 2 ? 0 : list;
    place_list(ev, g, aim, cal, cal == list ? count : 4, delta, placed);
    place_list(ev, g, aim, 2, list == 2 ? count : 4, delta, placed);
    placed_at[n] = placed;
  };
  bench.algo = [&](const Score& s, uint64_t) { return score_bits(s.score, thresholds); };

  std::array<std::array<int, 3>, kBdtListFeatures> seen{};
  bench.scored = [&](const Score& s, uint64_t n) {
    auto p = placed_at.find(n);
    if (p != placed_at.end() && s.trig_en) check_placed(env, s, p->second);
    placed_at.erase(placed_at.begin(), p);
  };
  bench.recorded = [&](const Score& s, const RecordBeats&, uint64_t) {
    for (int t = 0; t < kBdtTrees; ++t) {
      const BdtNode& node = s.tables->tree[t].node[0];
      int f = node.feature;
      if (f >= kBdtListFeatures || node.threshold != aim.thr[f] || !s.ref.entry_valid(f)) continue;
      int d = static_cast<int>(s.ref.x[f]) - aim.thr[f];
      if (d >= -1 && d <= 1) ++seen[f][d + 1];
    }
  };

  env.start([&] {
    spaced_accepts(env);
    score_algorithms(env, thresholds);
    env.write_mask(~0ull);
    bench.load(tables_for(order[0]));
    focus.push_back({0, order[0]});
  });
  bench.copied();
  env.run_crossings(100);
  for (int p = 1; p < 4; ++p) {
    bench.load(tables_for(order[p]));
    focus.push_back({bench.swap_request(), order[p]});
    bench.swap_wait();
    env.run_crossings(100);
  }
  bench.finish();

  int least = 1 << 30;
  for (int f = 0; f < kBdtListFeatures; ++f)
    for (int d = 0; d < 3; ++d) {
      least = std::min(least, seen[f][d]);
      env.expect(seen[f][d] >= 3, 0, "records with " + feature_name(f) + " at threshold " + std::to_string(d - 1), 3,
                 seen[f][d]);
    }
  std::printf("each feature at each step from its threshold in at least %d records\n", least);
}

// features 48 to 63 and invalid list entries read 0
void test_bdt_zero_features(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const Aim aim = draw_aim(g);

  BdtTables high;
  int always = static_cast<int>(g.uniform(0, 15));
  for (int t = 0; t < kBdtTrees; ++t) {
    // one tree at threshold 0 takes d = 1 on a feature that reads 0
    uint16_t thr = t == always ? 0 : t % 2 ? static_cast<uint16_t>(g.uniform(1, 65535)) : 1;
    std::vector<int16_t> v = distinct_leaves(g, 2);
    high.tree[t] = one_node(g, kBdtListFeatures + t, thr, v[0], v[1]);
  }
  auto entries = [&](int part) {
    BdtTables t;
    for (int k = 0; k < kBdtTrees; ++k) {
      std::vector<int16_t> v = distinct_leaves(g, 2);
      t.tree[k] = one_node(g, 16 * part + k, 1, v[0], v[1]);
    }
    return t;
  };
  const std::vector<int> thresholds = even_thresholds(-32000, 32000);

  int stage = 0;   // 0: features 48 to 63 on full lists, then 1 to 3: list features at threshold 1
  std::vector<std::pair<uint64_t, int>> stages;
  uint64_t cycle = 0;
  Bench bench(env);
  bench.place = [&](Event& ev, uint64_t n, bool predicted) {
    if (stages.empty()) return;
    for (auto& [from, s] : stages)
      if (n >= from) stage = s;
    std::array<int, kBdtListFeatures> delta = random_delta(g);
    Placed placed;
    placed.fill(-1);
    const int kinds[3] = {0, 1, 3};
    if (stage == 0) {
      for (int& d : delta) d = std::max(d, 0);
      place_list(ev, g, aim, kinds[n % 3], 4, delta, placed);
      place_list(ev, g, aim, 2, 4, delta, placed);
      return;
    }
    int step = predicted ? static_cast<int>(cycle++) : static_cast<int>(g.uniform(0, 74));
    place_list(ev, g, aim, kinds[step / 25 % 3], step / 5 % 5, delta, placed);
    place_list(ev, g, aim, 2, step % 5, delta, placed);
  };
  bench.algo = [&](const Score& s, uint64_t) { return score_bits(s.score, thresholds); };

  std::array<int, kBdtListFeatures> invalid{}, valid{};
  int high_records = 0;
  std::array<int, kBdtListFeatures> high_nonzero{};
  bench.recorded = [&](const Score& s, const RecordBeats&, uint64_t) {
    for (int t = 0; t < kBdtTrees; ++t) {
      const BdtNode& node = s.tables->tree[t].node[0];
      if (node.feature >= kBdtListFeatures) {
        if (t == 0) ++high_records;
        continue;
      }
      if (node.threshold != 1) continue;
      if (!s.ref.entry_valid(node.feature))
        ++invalid[node.feature];
      else if (s.ref.x[node.feature] > 0)
        ++valid[node.feature];
    }
    if (s.tables->tree[0].node[0].feature >= kBdtListFeatures)
      for (int f = 0; f < kBdtListFeatures; ++f) high_nonzero[f] += s.ref.x[f] > 0;
  };

  env.start([&] {
    spaced_accepts(env);
    score_algorithms(env, thresholds);
    env.write_mask(~0ull);
    bench.load(high);
    stages.push_back({0, 0});
  });
  bench.copied();
  env.run_crossings(80);
  for (int part = 0; part < 3; ++part) {
    bench.load(entries(part));
    stages.push_back({bench.swap_request(), part + 1});
    bench.swap_wait();
    env.run_crossings(100);
  }
  bench.finish();

  for (int f = 0; f < kBdtListFeatures; ++f) {
    env.expect(invalid[f] >= 2, 0, "records with " + feature_name(f) + " in an invalid entry", 2, invalid[f]);
    env.expect(valid[f] >= 2, 0, "records with " + feature_name(f) + " valid and above 0", 2, valid[f]);
  }
  env.expect(high_records >= 8, 0, "records with trees on features 48 to 63", 8, high_records);
  for (int f = 0; f < kBdtListFeatures; ++f)
    env.expect(high_nonzero[f] >= 2, 0, "records with trees on features 48 to 63 and " + feature_name(f) + " above 0",
               2, high_nonzero[f]);
}

// trees of depth 0 to 4 written with threshold-0 nodes below their depth, every leaf steered to
void test_bdt_depth(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  std::array<int, kBdtTrees> depth = {4, 4, 4, 4, 4, 3, 3, 3, 3, 2, 2, 2, 1, 1, 1, 0};
  std::shuffle(depth.begin(), depth.end(), g.rng());

  // level l of tree t decides on muon position feature level_feature[t][l], at a threshold of each node
  std::array<std::array<int, 4>, kBdtTrees> level_feature{};
  BdtTables tables;
  std::array<std::vector<int>, kBdtTrees> reachable;
  for (int t = 0; t < kBdtTrees; ++t) {
    int m = depth[t];
    std::array<int, 8> pick = {0, 1, 2, 3, 4, 5, 6, 7};
    std::shuffle(pick.begin(), pick.end(), g.rng());
    std::vector<BdtNode> upper;
    for (int l = 0; l < m; ++l) {
      int f = kMuonPosition[pick[l]];
      level_feature[t][l] = f;
      std::set<unsigned> used;
      for (int k = 0; k < (1 << l); ++k) {
        unsigned thr;
        do thr = g.uniform(1, feature_max(f));
        while (!used.insert(thr).second);
        upper.push_back(BdtNode{static_cast<uint8_t>(f), static_cast<uint16_t>(thr)});
      }
    }
    std::vector<int16_t> values = distinct_leaves(g, kBdtLeaves);
    std::vector<int16_t> leaves(values.begin(), values.begin() + (1 << m));
    tables.tree[t] = bdt_depth(m, upper, leaves);
    for (unsigned d = 0; d < (1u << m); ++d) reachable[t].push_back(bdt_depth_leaf(m, d));
    // leaves a tree of this depth cannot reach hold values of their own
    size_t spare = leaves.size();
    for (int k = 0; k < kBdtLeaves; ++k)
      if (std::find(reachable[t].begin(), reachable[t].end(), k) == reachable[t].end())
        tables.tree[t].leaf[k] = values[spare++];
    // nodes below the depth keep threshold 0 on any feature
    for (int n = (1 << m) - 1; n < kBdtNodes; ++n) tables.tree[t].node[n].feature = static_cast<uint8_t>(g.uniform(0, 63));
  }
  const std::vector<int> thresholds = even_thresholds(-32768, 32752);

  std::array<std::array<int, kBdtLeaves>, kBdtTrees> reached{};
  Bench bench(env);
  bench.place = [&](Event& ev, uint64_t, bool predicted) {
    std::map<int, int> value;   // muon position feature to its value
    // trees with the most leaves still to reach pick their paths first
    std::array<int, kBdtTrees> trees, missing{};
    std::iota(trees.begin(), trees.end(), 0);
    std::shuffle(trees.begin(), trees.end(), g.rng());
    for (int t = 0; t < kBdtTrees; ++t)
      for (int k : reachable[t]) missing[t] += reached[t][k] == 0;
    std::stable_sort(trees.begin(), trees.end(), [&](int a, int b) { return missing[a] > missing[b]; });
    for (int t : trees) {
      int m = depth[t];
      if (m == 0 || (!predicted && g.chance(0.5))) continue;
      // the leaf reached least so far, so the recorded crossings cover every one
      int best = -1;
      for (size_t i = 0; i < reachable[t].size(); ++i) {
        int k = reachable[t][i];
        if (best < 0 || reached[t][k] < reached[t][reachable[t][best]] ||
            (reached[t][k] == reached[t][reachable[t][best]] && g.chance(0.5)))
          best = static_cast<int>(i);
      }
      unsigned d = static_cast<unsigned>(best);
      bool free = true;
      for (int l = 0; l < m; ++l) free = free && !value.count(level_feature[t][l]);
      if (!free) continue;
      int n = 0;
      for (int l = 0; l < m; ++l) {
        unsigned bit = (d >> (m - 1 - l)) & 1u;
        value[level_feature[t][l]] = tables.tree[t].node[n].threshold - 1 + static_cast<int>(bit);
        n = 2 * n + 1 + static_cast<int>(bit);
      }
    }
    for (int e = 0; e < 4; ++e) {
      int eta = bdt_feature(2, e, 1), phi = bdt_feature(2, e, 2);
      unsigned pt = 400 - 100 * e + g.uniform(0, 90);
      g.muon(ev, kMuonSlots[e], value.count(eta) ? value[eta] : g.uniform(0, 127),
             value.count(phi) ? value[phi] : g.uniform(0, 255), pt, g.uniform(0, 15));
    }
  };
  bench.algo = [&](const Score& s, uint64_t) { return score_bits(s.score, thresholds); };
  bench.recorded = [&](const Score& s, const RecordBeats&, uint64_t) {
    for (int t = 0; t < kBdtTrees; ++t) ++reached[t][s.leaf[t]];
  };

  env.start([&] {
    spaced_accepts(env);
    score_algorithms(env, thresholds);
    env.write_mask(~0ull);
    env.write_ok(EUL_SHADOW(EUL_BANK_MUO_DUP), 0);
    bench.load(tables);
  });
  bench.copied();
  env.run_crossings(500);
  bench.finish();

  std::set<int> indices;
  int missing = 0;
  for (int t = 0; t < kBdtTrees; ++t)
    for (int k = 0; k < kBdtLeaves; ++k) {
      bool can = std::find(reachable[t].begin(), reachable[t].end(), k) != reachable[t].end();
      if (can && reached[t][k] == 0) {
        ++missing;
        env.error(0, "records reaching leaf " + std::to_string(k) + " of tree " + std::to_string(t) + " (depth " +
                         std::to_string(depth[t]) + ")", 1, 0);
      }
      if (!can && reached[t][k] > 0)
        env.error(0, "leaf " + std::to_string(k) + " of tree " + std::to_string(t) + " reached below depth " +
                         std::to_string(depth[t]), 0, reached[t][k]);
      if (reached[t][k]) indices.insert(k);
    }
  env.expect(indices.size() == kBdtLeaves, 0, "leaf indices reached in records", kBdtLeaves, indices.size());
  std::printf("every reachable leaf of every tree recorded, %d missing\n", missing);
}

// leaves at +2047 and -2048, mixtures of the two, and random table words read back
void test_bdt_extremes(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);

  std::vector<int> thresholds = {-32768, -32767, -32766, -28674, -28673, -28672, -2, -1, 0, 1, 2,
                                 28656, 28657, 28658, 32751, 32752, 32753, 32767};
  const int fill = kAlgoBits - 1 - static_cast<int>(thresholds.size());
  for (int k = 0; k < fill; ++k) thresholds.push_back(-32000 + 64000 * k / (fill - 1));

  auto random_nodes = [&](BdtTables& t) {
    for (auto& tree : t.tree)
      for (auto& node : tree.node) {
        int f = kMuonPosition[g.uniform(0, 7)];
        node = BdtNode{static_cast<uint8_t>(f), static_cast<uint16_t>(g.uniform(0, feature_max(f)))};
      }
  };
  auto uniform_leaves = [&](int16_t v) {
    BdtTables t;
    random_nodes(t);
    for (auto& tree : t.tree) tree.leaf.fill(v);
    return t;
  };
  // one tree of one sign among the others shows a leaf read without its sign
  auto mixed = [&]() {
    BdtTables t;
    random_nodes(t);
    for (auto& tree : t.tree)
      for (auto& leaf : tree.leaf) leaf = g.chance(0.5) ? kBdtLeafMax : kBdtLeafMin;
    return t;
  };

  Bench bench(env);
  bench.place = [&](Event& ev, uint64_t, bool) {
    traffic(env, ev);
    for (int e = 0; e < 4; ++e)
      if (!ev.muons[kMuonSlots[e]].valid)
        g.muon(ev, kMuonSlots[e], g.uniform(0, 127), g.uniform(0, 255), g.uniform(0, 511), g.uniform(0, 15));
  };
  bench.algo = [&](const Score& s, uint64_t) { return score_bits(s.score, thresholds); };
  std::map<int32_t, int> scores_recorded;
  bench.recorded = [&](const Score& s, const RecordBeats&, uint64_t) { ++scores_recorded[s.score]; };

  env.start([&] {
    spaced_accepts(env);
    score_algorithms(env, thresholds);
    env.write_mask(~0ull);
  });
  bench.copied();
  // tables as reset: every path reaches leaf 15, which holds 0
  env.run_crossings(40);

  const BdtTables stages[3] = {uniform_leaves(kBdtLeafMax), uniform_leaves(kBdtLeafMin), mixed()};
  for (const BdtTables& t : stages) {
    bench.load(t);
    bench.swap_request();
    bench.swap_wait();
    env.run_crossings(60);
  }

  // every word with random data; reserved bits read 0, partial writes end in an error
  BdtTables written;
  std::array<uint32_t, 512> word{};
  for (int w = 0; w < 512; ++w) {
    word[w] = static_cast<uint32_t>(g.rng()());
    ApbResult r = env.write(kBdtNodeBase + 4u * w, word[w]);
    env.expect(!r.err, 0, "pslverr_o on boosted-tree table write " + std::to_string(w), 0, 1);
  }
  auto expected_word = [&](int w) -> uint32_t {
    if (w < 256) return w % 16 == 15 ? 0u : word[w] & 0x003FFFFFu;
    return word[w] & 0xFFFu;
  };
  for (int t = 0; t < kBdtTrees; ++t) {
    for (int n = 0; n < kBdtNodes; ++n) {
      uint32_t v = expected_word(16 * t + n);
      written.tree[t].node[n] = BdtNode{static_cast<uint8_t>(v >> 16), static_cast<uint16_t>(v)};
    }
    for (int k = 0; k < kBdtLeaves; ++k) written.tree[t].leaf[k] = bdt_leaf_value(expected_word(256 + 16 * t + k));
  }
  for (int i = 0; i < 8; ++i) {
    int w = static_cast<int>(g.uniform(0, 511));
    uint8_t strobe = static_cast<uint8_t>(g.uniform(1, 14));
    ApbResult r = env.write(kBdtNodeBase + 4u * w, ~word[w], strobe);
    env.expect(r.err, 0, "pslverr_o on a table write with pstrb " + std::to_string(strobe), 1, 0);
  }
  auto read_back = [&](const std::string& when) {
    for (int w = 0; w < 512; ++w) {
      ApbResult r = env.read(kBdtNodeBase + 4u * w);
      env.expect(!r.err && r.rdata == expected_word(w), 0, "boosted-tree word " + std::to_string(w) + " " + when,
                 expected_word(w), r.rdata);
    }
  };
  read_back("after its write");
  bench.assume(written);
  bench.swap_request();
  bench.swap_wait();
  read_back("copied back into the shadow bank");
  env.run_crossings(60);
  bench.finish();

  const int32_t top = kBdtTrees * kBdtLeafMax, bottom = kBdtTrees * kBdtLeafMin;
  env.expect(scores_recorded[0] >= 5, 0, "records with the score of the reset tables", 5, scores_recorded[0]);
  env.expect(scores_recorded[top] >= 5, 0, "records with score 32752", 5, scores_recorded[top]);
  env.expect(scores_recorded[bottom] >= 5, 0, "records with score -32768", 5, scores_recorded[bottom]);
  int mixtures = 0;
  for (auto& [score, count] : scores_recorded)
    if (score != top && score != bottom && (score - bottom) % (kBdtLeafMax - kBdtLeafMin) == 0) mixtures += count;
  env.expect(mixtures >= 5, 0, "records with a mixture of extreme leaves", 5, mixtures);
}

// score conditions at one below, at and one above the scores of a steered tree, with negative thresholds
void test_bdt_score_cond(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const int steer[4] = {kMuonPosition[0], kMuonPosition[1], kMuonPosition[2], kMuonPosition[3]};

  struct Stage {
    int16_t constant;
    std::vector<int16_t> leaves;
    std::vector<int> thresholds;
    BdtTables tables;
  };
  auto make_stage = [&](int16_t constant, std::vector<int16_t> fixed) {
    Stage st;
    st.constant = constant;
    std::set<int> used(fixed.begin(), fixed.end());
    std::vector<int16_t> more = distinct_leaves(g, kBdtLeaves - fixed.size(), used);
    st.leaves = fixed;
    st.leaves.insert(st.leaves.end(), more.begin(), more.end());
    std::shuffle(st.leaves.begin(), st.leaves.end(), g.rng());
    std::vector<BdtNode> upper;
    for (int l = 0; l < 4; ++l)
      for (int k = 0; k < (1 << l); ++k)
        upper.push_back(BdtNode{static_cast<uint8_t>(steer[l]), static_cast<uint16_t>(g.uniform(1, feature_max(steer[l])))});
    st.tables.tree[0] = bdt_depth(4, upper, st.leaves);
    for (int t = 1; t < kBdtTrees; ++t) st.tables.tree[t] = bdt_constant(constant, leaf_value(g));
    std::set<int> thr;
    int32_t base = (kBdtTrees - 1) * constant;
    for (int16_t v : st.leaves)
      for (int d = -1; d <= 1; ++d) {
        int x = base + v + d;
        if (x >= -32768 && x <= 32767) thr.insert(x);
      }
    while (thr.size() < kAlgoBits - 1) thr.insert(static_cast<int>(g.uniform(0, 65535)) - 32768);
    st.thresholds.assign(thr.begin(), thr.end());
    st.thresholds.resize(kAlgoBits - 1);
    std::shuffle(st.thresholds.begin(), st.thresholds.end(), g.rng());
    return st;
  };
  std::vector<Stage> stages = {make_stage(kBdtLeafMin, {kBdtLeafMin, -2047, 0}),
                               make_stage(0, {-2, -1, 0, 1, 2, kBdtLeafMin, kBdtLeafMax}),
                               make_stage(kBdtLeafMax, {kBdtLeafMax, 2046, 0})};
  std::shuffle(stages.begin(), stages.end(), g.rng());

  std::vector<std::pair<uint64_t, int>> timeline;   // first crossing of each stage
  auto stage_of = [&](uint64_t n) {
    int s = 0;
    for (auto& [from, i] : timeline)
      if (n >= from) s = i;
    return s;
  };
  uint64_t cycle = 0;
  Bench bench(env);
  bench.place = [&](Event& ev, uint64_t n, bool predicted) {
    const Stage& st = stages[stage_of(n)];
    unsigned leaf = predicted ? static_cast<unsigned>(cycle++ % kBdtLeaves) : g.uniform(0, 15);
    std::array<int, 4> value{};
    int node = 0;
    for (int l = 0; l < 4; ++l) {
      unsigned bit = (leaf >> (3 - l)) & 1u;
      value[l] = st.tables.tree[0].node[node].threshold - 1 + static_cast<int>(bit);
      node = 2 * node + 1 + static_cast<int>(bit);
    }
    for (int e = 0; e < 4; ++e) {
      unsigned eta = e < 2 ? static_cast<unsigned>(value[2 * e]) : g.uniform(0, 127);
      unsigned phi = e < 2 ? static_cast<unsigned>(value[2 * e + 1]) : g.uniform(0, 255);
      g.muon(ev, kMuonSlots[e], eta, phi, 400 - 100 * e + g.uniform(0, 90), g.uniform(0, 15));
    }
  };
  std::vector<std::array<int, 3>> relation;   // per stage: decisions at one below, at and one above a threshold
  std::vector<std::set<int>> leaves_seen(stages.size());
  bench.algo = [&](const Score& s, uint64_t n) {
    int i = stage_of(n);
    const Stage& st = stages[i];
    leaves_seen[i].insert(s.leaf[0]);
    for (int thr : st.thresholds)
      if (s.score - thr >= -1 && s.score - thr <= 1) ++relation[i][s.score - thr + 1];
    return score_bits(s.score, st.thresholds);
  };
  relation.resize(stages.size());

  env.start([&] {
    spaced_accepts(env);
    score_algorithms(env, stages[0].thresholds);
    env.write_mask(~0ull);
    env.write_ok(EUL_SHADOW(EUL_BANK_MUO_DUP), 0);
    bench.load(stages[0].tables);
    timeline.push_back({0, 0});
  });
  bench.copied();
  env.run_crossings(80);
  for (size_t i = 1; i < stages.size(); ++i) {
    score_conditions(env, stages[i].thresholds);
    bench.load(stages[i].tables);
    timeline.push_back({bench.swap_request(), static_cast<int>(i)});
    bench.swap_wait();
    env.run_crossings(80);
  }
  bench.finish();

  for (size_t i = 0; i < stages.size(); ++i) {
    std::string name = "stage with constant trees at " + std::to_string(stages[i].constant);
    env.expect(leaves_seen[i].size() == kBdtLeaves, 0, "leaves of the steered tree reached, " + name, kBdtLeaves,
               leaves_seen[i].size());
    for (int d = 0; d < 3; ++d)
      env.expect(relation[i][d] >= 20, 0, "condition bits with the score at threshold " + std::to_string(d - 1) + ", " + name,
                 20, relation[i][d]);
  }
}

// the score condition beside object, sum and true conditions, with a veto, prescales and a mask
void test_bdt_menu(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  const int steer[4] = {kMuonPosition[0], kMuonPosition[1], kMuonPosition[2], kMuonPosition[3]};

  std::vector<int16_t> leaves = distinct_leaves(g, kBdtLeaves);
  std::vector<int16_t> sorted = leaves;
  std::sort(sorted.begin(), sorted.end());
  BdtTables tables;
  std::vector<BdtNode> upper;
  for (int l = 0; l < 4; ++l)
    for (int k = 0; k < (1 << l); ++k)
      upper.push_back(BdtNode{static_cast<uint8_t>(steer[l]), static_cast<uint16_t>(g.uniform(1, feature_max(steer[l])))});
  tables.tree[0] = bdt_depth(4, upper, leaves);
  // tree 1 adds 0 or a step on the leading muon pT
  const unsigned pt_split = g.uniform(150, 350);
  tables.tree[1] = one_node(g, bdt_feature(2, 0, 0), static_cast<uint16_t>(pt_split), 0, 7);

  const int low = sorted[3], mid = sorted[7], high = sorted[11];
  const unsigned muon_pt = g.uniform(250, 400), et_thr = g.uniform(150, 450);
  struct Algo {
    std::array<int, 4> cond;
    int veto;
    uint32_t truth;
    uint32_t prescale;
    bool masked;
  };
  auto any = [](auto f) { return truth_table(f); };
  std::vector<Algo> algos = {
      {{0, 0, 0, 0}, 127, kFirstOnly, 256, false},
      {{1, 3, 0, 0}, 127, any([](bool a, bool b, bool, bool, bool v) { return a && b && !v; }), 256, false},
      {{1, 1, 1, 1}, 2, kFirstOnly, 256, false},
      {{1, 5, 0, 0}, 127, any([](bool a, bool b, bool, bool, bool v) { return (a || b) && !v; }), 512, false},
      {{1, 4, 0, 0}, 127, any([](bool a, bool b, bool, bool, bool v) { return !a && b && !v; }), 384, false},
      {{6, 6, 6, 6}, 127, kFirstOnly, 768, true},
      {{1, 3, 6, 5}, 2, static_cast<uint32_t>(g.rng()()), g.uniform(256, 1024), false},
      {{2, 2, 2, 2}, 127, kFirstOnly, 0, false},
      {{6, 4, 0, 0}, 1, any([](bool a, bool b, bool, bool, bool v) { return a != b || v; }), 256 + g.uniform(1, 255),
       false},
  };
  uint64_t mask = 0;
  for (size_t a = 0; a < algos.size(); ++a)
    if (!algos[a].masked) mask |= 1ull << a;

  auto conditions = [&](const Score& s) {
    std::array<bool, 8> c{};
    int muons_over = 0;
    for (int e = 0; e < 4; ++e)
      if (s.ref.valid[2][e] && s.ref.x[bdt_feature(2, e, 0)] >= muon_pt) ++muons_over;
    c[0] = true;
    c[1] = s.score >= mid;
    c[2] = s.score >= high;
    c[3] = muons_over >= 1;
    c[4] = s.ref.muons >= 3;
    c[5] = s.ref.et >= et_thr;
    c[6] = s.score >= low;
    return c;
  };

  Bench bench(env);
  bench.place = [&](Event& ev, uint64_t, bool) {
    unsigned leaf = g.uniform(0, 15);
    std::array<int, 4> value{};
    int node = 0;
    for (int l = 0; l < 4; ++l) {
      unsigned bit = (leaf >> (3 - l)) & 1u;
      value[l] = tables.tree[0].node[node].threshold - 1 + static_cast<int>(bit);
      node = 2 * node + 1 + static_cast<int>(bit);
    }
    int count = static_cast<int>(g.uniform(2, 4));
    std::vector<unsigned> pts;
    for (int e = 0; e < count; ++e) pts.push_back(g.uniform(0, 511));
    std::sort(pts.rbegin(), pts.rend());
    for (int e = 0; e < count; ++e) {
      unsigned eta = e < 2 ? static_cast<unsigned>(value[2 * e]) : g.uniform(0, 127);
      unsigned phi = e < 2 ? static_cast<unsigned>(value[2 * e + 1]) : g.uniform(0, 255);
      // equal pT keeps candidate order, which is entry order here
      g.muon(ev, kMuonSlots[e], eta, phi, pts[e], g.uniform(0, 15));
    }
    int showers = static_cast<int>(g.uniform(0, 3));
    for (int i = 0; i < showers; ++i) put_egamma(ev, static_cast<int>(g.uniform(0, 18)), 16 * i + static_cast<int>(g.uniform(0, 11)), g.uniform(9, 400));
  };

  std::array<uint32_t, kAlgoBits> acc{};
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> expected_bits;   // before and after prescale and mask
  std::array<int, 8> cond_true{}, cond_false{};
  bench.algo = [&](const Score& s, uint64_t n) {
    std::array<bool, 8> c = conditions(s);
    for (int i = 1; i < 7; ++i) ++(c[i] ? cond_true : cond_false)[i];
    uint64_t pre = 0, post = 0;
    for (size_t a = 0; a < algos.size(); ++a) {
      const Algo& al = algos[a];
      auto bit = [&](int i) { return i == 127 ? false : c[i]; };
      unsigned index = (bit(al.cond[0]) ? 1u : 0u) | (bit(al.cond[1]) ? 2u : 0u) | (bit(al.cond[2]) ? 4u : 0u) |
                       (bit(al.cond[3]) ? 8u : 0u) | (bit(al.veto) ? 16u : 0u);
      if (!((al.truth >> index) & 1u)) continue;
      pre |= 1ull << a;
      uint32_t p = al.prescale;
      if (p == 0) continue;
      if (p < 256) p = 256;
      acc[a] += 256;
      if (acc[a] >= p) {
        acc[a] -= p;
        if (!al.masked) post |= 1ull << a;
      }
    }
    expected_bits[n] = {pre, post};
    return post;
  };
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> record_bits;
  bench.recorded = [&](const Score&, const RecordBeats& r, uint64_t n) { record_bits[n] = {r[1], r[2]}; };

  env.start([&] {
    spaced_accepts(env);
    env.write_cond(1, bdt_cond(mid, junk(g)));
    env.write_cond(2, bdt_cond(high, junk(g)));
    env.write_cond(3, cond_count(muon, muon_pt, 0, 127, 0, 1));
    env.write_cond(4, cond_count(muon, 0, 0, 127, 0, 3));
    env.write_cond(5, cond_sum(0));
    env.write_cond(6, bdt_cond(low, junk(g)));
    env.write_ok(EUL_SHADOW(EUL_BANK_SUM_ET_THR(0)), et_thr);
    env.write_ok(EUL_SHADOW(EUL_BANK_MUO_DUP), 0);
    for (size_t a = 0; a < algos.size(); ++a)
      env.write_algo(static_cast<int>(a), algos[a].cond, algos[a].veto, algos[a].truth, algos[a].prescale);
    env.write_mask(mask);
    bench.load(tables);
  });
  bench.copied();
  env.run_crossings(400);
  bench.finish();

  int compared = 0;
  for (auto& [n, bits] : record_bits) {
    auto it = expected_bits.find(n);
    const Score* s = bench.score(n);
    uint64_t index = s ? s->index : 0;
    if (it == expected_bits.end()) {
      env.error(index, "record of a crossing with no expected algorithm bits", 1, 0);
      continue;
    }
    env.expect(bits.first == it->second.first, index, "record beat 1 (reference conditions)", it->second.first, bits.first);
    env.expect(bits.second == it->second.second, index, "record beat 2 (reference conditions and prescales)",
               it->second.second, bits.second);
    ++compared;
  }
  env.expect(compared >= 50, 0, "records compared with the reference algorithm bits", 50, compared);
  const char* names[7] = {"", "score at the middle", "score at the top", "muon over pT", "three muons", "ET sum",
                          "score at the bottom"};
  for (int i = 1; i < 7; ++i)
    env.expect(cond_true[i] >= 20 && cond_false[i] >= 20, 0, std::string("crossings with condition ") + names[i] +
               " true and false", 20, std::min(cond_true[i], cond_false[i]));
}

}  // namespace tb
