#include "tests_bdt_cfg.h"

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bdt_tables.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

using TablesPtr = std::shared_ptr<const BdtTables>;

constexpr int kVeto = 127;
constexpr uint64_t kCopyDone = 160;   // past the latest end of the swap copy, L + 50

uint64_t score_bits(int32_t score) { return static_cast<uint16_t>(static_cast<int16_t>(score)); }

int16_t leaf_value(Gen& g) { return static_cast<int16_t>(static_cast<int>(g.uniform(0, 4095)) - 2048); }

uint32_t node_addr_any(unsigned word) { return kBdtNodeBase + 4u * word; }
uint32_t leaf_addr_any(unsigned word) { return kBdtLeafBase + 4u * word; }

// type 5 with a signed threshold in [20:5]; with noise, every field the type ignores is random
eul::calc::CondWord score_cond(int16_t thr, Gen* noise) {
  eul::calc::CondWord w{};
  if (noise)
    for (auto& word : w) word = static_cast<uint32_t>(noise->rng()());
  w[0] &= ~0x001FFFE7u;
  w[0] |= 5u | (static_cast<uint32_t>(static_cast<uint16_t>(thr)) << 5);
  return w;
}

int32_t model_score(const eul::CrossingResult& x) { return x.lists.score; }

// score conditions of one bank and the algorithms that read them
struct ScoreCond {
  int cond = 0;
  int16_t thr = 0;
  bool noisy = false;
};

struct ScoreAlgo {
  int algo = 0;
  int lo = 0, hi = -1;   // entries of the condition list: true when score >= lo's and not score >= hi's
  bool unmasked = true;
};

struct Image {
  TablesPtr tables = std::make_shared<const BdtTables>();
  std::vector<ScoreCond> conds;
  std::vector<ScoreAlgo> algos;
  uint64_t other_mask = 0;   // algorithms the test writes itself
  int version = 0;

  uint64_t algo_bits() const {
    uint64_t m = 0;
    for (auto& a : algos) m |= 1ull << a.algo;
    return m;
  }
  uint64_t mask() const {
    uint64_t m = other_mask;
    for (auto& a : algos)
      if (a.unmasked) m |= 1ull << a.algo;
    return m;
  }
  uint64_t prelim(int32_t score) const {
    uint64_t bits = 0;
    for (auto& a : algos) {
      bool lo = score >= conds[a.lo].thr;
      bool hi = a.hi >= 0 && score >= conds[a.hi].thr;
      if (lo && !hi) bits |= 1ull << a.algo;
    }
    return bits;
  }
};
using ImagePtr = std::shared_ptr<const Image>;

struct Expected {
  uint64_t index = 0;
  int bank = 0;
  uint64_t pre = 0;   // score algorithms, after the trigger-enable gate
  ImagePtr image;
};

using Sides = std::array<std::array<std::array<uint32_t, 2>, kBdtNodes>, kBdtTrees>;

// own score of every crossing from the model's sorted lists and from each record's entries, with the
// tables and score menu the test wrote into the crossing's bank
class ScoreBook {
 public:
  explicit ScoreBook(Env& env) : env_(env) {
    bank_[0] = bank_[1] = std::make_shared<const Image>();
    env.on_crossing = [this](const eul::CrossingResult& x, const Event* ev) { crossing(x, ev); };
    env.on_record = [this](const RecordBeats& r, uint64_t n) { record(r, n); };
  }

  ImagePtr shadow_image() const { return bank_[env_.shadow_bank()]; }
  const Expected* expected(uint64_t n) const {
    auto it = expected_.find(n);
    return it == expected_.end() ? nullptr : &it->second;
  }

  // everything of the image into the shadow bank
  void stage(Image image) {
    bdt_write(env_, *image.tables);
    write_menu(image);
    publish(std::move(image));
  }

  // the menu alone, with the tables the shadow bank already holds
  void stage_menu(Image image) {
    write_menu(image);
    image.tables = shadow_image()->tables;
    publish(std::move(image));
  }

  void write_menu(const Image& image) {
    for (auto& c : image.conds) {
      Gen* noise = c.noisy ? &env_.gen : nullptr;
      env_.write_cond(c.cond, score_cond(c.thr, noise));
    }
    for (auto& a : image.algos) {
      int lo = image.conds[a.lo].cond;
      if (a.hi < 0) {
        env_.write_algo(a.algo, {lo, lo, lo, lo}, kVeto, kFirstOnly, 256);
      } else {
        int hi = image.conds[a.hi].cond;
        uint32_t window = truth_table([](bool c0, bool c1, bool, bool, bool v) { return c0 && !c1 && !v; });
        env_.write_algo(a.algo, {lo, hi, lo, lo}, kVeto, window, 256);
      }
    }
    env_.write_mask(image.mask());
  }

  void write_node(int tree, int node, const BdtNode& value) {
    env_.write_ok(bdt_node_addr(tree, node), bdt_node_word(value));
    note_node(tree, node, value);
  }

  // words the test wrote itself through APB
  void note_node(int tree, int node, const BdtNode& value) {
    BdtTables tables = *shadow_image()->tables;
    tables.tree[tree].node[node] = value;
    note_tables(tables);
  }

  void note_leaf(int tree, int leaf, int16_t value) {
    BdtTables tables = *shadow_image()->tables;
    tables.tree[tree].leaf[leaf] = value;
    note_tables(tables);
  }

  // a swap at a marker of the given phase; returns the marker crossing by grid index
  uint64_t swap(int phase) {
    env_.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    uint64_t marker = env_.next_grid(env_.now() + 20, phase);
    env_.orbit_pulse(marker, 1);
    return env_.grid_index(env_.next_grid(marker, 0));
  }

  // after the copy window, the shadow bank holds a copy of the new active bank
  void settle(uint64_t marker_n) {
    env_.run_to(std::max(env_.now(), env_.grid(marker_n) + kCopyDone));
    copied();
  }

  void copied() {
    ApbResult status = env_.read(EUL_REG_STATUS);
    env_.expect(!(status.rdata & EUL_STATUS_SWAP_PENDING), 0, "STATUS swap pending after the copy window", 0, 1);
    int active = 1 - env_.shadow_bank();
    env_.expect((status.rdata & EUL_STATUS_ACTIVE_BANK) == static_cast<uint32_t>(active), 0, "STATUS active bank",
                active, status.rdata & EUL_STATUS_ACTIVE_BANK);
    bank_[env_.shadow_bank()] = bank_[active];
  }

  void reset() { bank_[0] = bank_[1] = std::make_shared<const Image>(); }

  // the decisions seen so far, score algorithms against the own calculation
  void sweep() {
    for (; next_decision_ < env_.decisions.size(); ++next_decision_) {
      const SeenDecision& d = env_.decisions[next_decision_];
      const Expected* e = expected(d.n);
      if (!e || e->index != d.index) continue;
      uint64_t mask = e->image->algo_bits();
      uint64_t want = e->pre & e->image->mask();
      env_.expect((d.algo & mask) == want, d.index, "l1a_algo_o score algorithms (own score)", want, d.algo & mask);
      ++decisions_checked;
    }
  }

  // nodes on a list feature with a threshold above 0, visited often enough, and how many went both ways
  void both_ways(int& roots, int& roots_both, int& nodes, int& nodes_both) const {
    roots = roots_both = nodes = nodes_both = 0;
    for (auto& [version, sides] : sides_) {
      auto it = versions_.find(version);
      if (it == versions_.end()) continue;
      const BdtTables& t = *it->second;
      for (int tree = 0; tree < kBdtTrees; ++tree)
        for (int n = 0; n < kBdtNodes; ++n) {
          const BdtNode& node = t.tree[tree].node[n];
          const auto& s = sides[tree][n];
          if (node.feature >= kBdtListFeatures || node.threshold == 0 || s[0] + s[1] < 20) continue;
          bool both = s[0] > 0 && s[1] > 0;
          ++nodes;
          nodes_both += both;
          if (n == 0) {
            ++roots;
            roots_both += both;
          }
        }
    }
  }

  const std::vector<BdtFeatures>& recent() const { return recent_; }

  uint64_t crossings_checked = 0, decisions_checked = 0, records_checked = 0, records_nonzero = 0;
  uint64_t equal_hits = 0;
  std::map<int, std::pair<uint64_t, uint64_t>> cond_counts;   // condition to crossings false and true
  std::map<int16_t, uint64_t> record_scores;
  int32_t score_min = 0, score_max = 0;

 private:
  void note_tables(const BdtTables& tables) {
    Image image = *shadow_image();
    image.tables = std::make_shared<const BdtTables>(tables);
    publish(std::move(image));
  }

  void publish(Image image) {
    image.version = ++version_;
    versions_[image.version] = image.tables;
    bank_[env_.shadow_bank()] = std::make_shared<const Image>(std::move(image));
  }

  void crossing(const eul::CrossingResult& x, const Event*) {
    sweep();
    uint64_t n = env_.grid_index(x.tag.start);
    ImagePtr image = bank_[x.tag.bank];
    BdtFeatures f = tb::bdt_features(x.lists);
    int32_t score = bdt_score(*image->tables, f);
    ++crossings_checked;
    env_.expect(model_score(x) == score, x.tag.index, "score (own calculation against the model)", score_bits(score),
                score_bits(model_score(x)));
    score_min = std::min(score_min, score);
    score_max = std::max(score_max, score);

    for (auto& c : image->conds) {
      bool want = score >= c.thr;
      env_.expect(x.cond[c.cond] == want, x.tag.index, "score condition " + std::to_string(c.cond) + " (model)", want,
                  x.cond[c.cond]);
      auto& count = cond_counts[c.cond];
      ++(want ? count.second : count.first);
      equal_hits += score == c.thr;
    }
    uint64_t pre = x.tag.trig_en ? image->prelim(score) : 0;
    uint64_t bits = image->algo_bits();
    env_.expect((x.algo_pre & bits) == pre, x.tag.index, "algorithm bits before prescale (model)", pre,
                x.algo_pre & bits);

    Sides& sides = sides_[image->version];
    for (int t = 0; t < kBdtTrees; ++t) {
      int node = 0;
      for (int level = 0; level < 4; ++level) {
        const BdtNode& b = image->tables->tree[t].node[node];
        int d = f[b.feature & 0x3F] >= b.threshold ? 1 : 0;
        ++sides[t][node][d];
        node = 2 * node + 1 + d;
      }
    }

    if (x.tag.trig_en) {
      if (recent_.size() < 256)
        recent_.push_back(f);
      else
        recent_[crossings_checked % 256] = f;
    }
    Expected e;
    e.index = x.tag.index;
    e.bank = x.tag.bank;
    e.pre = pre;
    e.image = image;
    expected_[n] = e;
    while (!expected_.empty() && expected_.begin()->first + 4000 < n) expected_.erase(expected_.begin());
  }

  void record(const RecordBeats& r, uint64_t n) {
    const Expected* e = expected(n);
    if (!e) {
      env_.error(0, "record of a crossing with no own score", n, r[0] & 0xFFF);
      return;
    }
    int bank = static_cast<int>((r[3] >> 31) & 1u);
    env_.expect(bank == e->bank, e->index, "record bank against the crossing's", e->bank, bank);
    BdtFeatures f = bdt_features(r.data(), kRecordBeats);
    int32_t score = bdt_score(*e->image->tables, f);
    env_.expect(r[28] == score_bits(score), e->index, "record beat 28 (own score from the record's entries)",
                score_bits(score), r[28]);
    uint64_t bits = e->image->algo_bits();
    env_.expect((r[1] & bits) == e->pre, e->index, "record beat 1 score algorithms (own score)", e->pre, r[1] & bits);
    ++records_checked;
    records_nonzero += score != 0;
    ++record_scores[static_cast<int16_t>(score)];
  }

  Env& env_;
  std::array<ImagePtr, 2> bank_;
  int version_ = 0;
  std::map<int, TablesPtr> versions_;
  std::map<int, Sides> sides_;
  std::map<uint64_t, Expected> expected_;
  size_t next_decision_ = 0;
  std::vector<BdtFeatures> recent_;
};

// nominal ranges before any event was seen
unsigned nominal_range(int feature) {
  static const unsigned range[4][3] = {{300, 19, 63}, {600, 9, 31}, {511, 79, 255}, {400, 9, 31}};
  return range[feature / 12][feature % 3];
}

// thresholds from features of real crossings, equal to a seen value or one above it
uint16_t draw_threshold(Gen& g, const std::vector<BdtFeatures>& seen, int feature) {
  if (g.chance(0.04)) return 0;
  for (int tries = 0; tries < 16 && !seen.empty(); ++tries) {
    const BdtFeatures& v = seen[g.uniform(0, static_cast<unsigned>(seen.size() - 1))];
    if (v[feature]) return static_cast<uint16_t>(std::min(0xFFFFu, v[feature] + g.uniform(0, 1)));
  }
  return static_cast<uint16_t>(g.uniform(1, nominal_range(feature)));
}

BdtTables draw_tables(Gen& g, const std::vector<BdtFeatures>& seen) {
  BdtTables t;
  for (auto& tree : t.tree) {
    for (auto& node : tree.node) {
      if (g.chance(0.08)) {
        node.feature = static_cast<uint8_t>(g.uniform(kBdtListFeatures, kBdtFeatures - 1));
        node.threshold = static_cast<uint16_t>(g.chance(0.3) ? 0 : g.uniform(1, 0xFFFF));
      } else {
        node.feature = static_cast<uint8_t>(g.uniform(0, kBdtListFeatures - 1));
        node.threshold = draw_threshold(g, seen, node.feature);
      }
    }
    for (auto& leaf : tree.leaf) leaf = leaf_value(g);
  }
  return t;
}

// every root on one leading ET or pT at one threshold and every leaf at an end of its range, so
// the score is exactly -32768 or 32752
BdtTables extreme_tables(Gen& g, const std::vector<BdtFeatures>& seen) {
  BdtTables t = draw_tables(g, seen);
  int feature = bdt_feature(static_cast<int>(g.uniform(0, 3)), 0, 0);
  BdtNode root{static_cast<uint8_t>(feature), draw_threshold(g, seen, feature)};
  if (root.threshold == 0) root.threshold = 1;
  for (auto& tree : t.tree) {
    tree.node[0] = root;
    for (int k = 0; k < kBdtLeaves; ++k) tree.leaf[k] = static_cast<int16_t>(k < 8 ? kBdtLeafMin : kBdtLeafMax);
  }
  return t;
}

// a rich event: pile-up, showers, jets, tracks and muons, tau showers and vertices
void rich_event(Env& env, Event& ev) {
  Gen& g = env.gen;
  traffic(env, ev, 0.02 + 0.02 * g.uniform(0, 4));
  tau_showers(env, ev, static_cast<int>(g.uniform(0, 3)), 30, 400);
  if (g.chance(0.5)) g.vertices(ev, {}, VertexPlan());
  g.random_muons(ev, static_cast<int>(g.uniform(0, 4)));
}

void expect_swap_error(Env& env, const ApbResult& r, const std::string& what) {
  env.expect(r.err, 0, what + " pslverr_o with a swap pending", 1, 0);
  env.expect(r.rdata == 0, 0, what + " prdata_o with a swap pending", 0, r.rdata);
}

}  // namespace

// random tables in both banks and a score menu at spread thresholds, under random traffic and backpressure
void test_bdt_random(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { rich_event(env, ev); };
  ScoreBook book(env);
  env.start([&] { standard_thresholds(env); });
  book.copied();
  env.run_crossings(40);

  const int rounds = 4;
  const double ready[rounds] = {1.0, 0.6, 0.35, 0.2};
  for (int round = 0; round < rounds; ++round) {
    // thresholds at quantiles of the new tables' scores over recent crossings
    Image image;
    BdtTables tables = round == 2 ? extreme_tables(g, book.recent()) : draw_tables(g, book.recent());
    image.tables = std::make_shared<const BdtTables>(tables);
    std::vector<int32_t> scores;
    std::map<int32_t, int> often;
    for (auto& f : book.recent()) {
      scores.push_back(bdt_score(tables, f));
      ++often[scores.back()];
    }
    std::sort(scores.begin(), scores.end());
    auto quantile = [&](double q) {
      return static_cast<int16_t>(scores.empty() ? 0 : scores[static_cast<size_t>(q * (scores.size() - 1))]);
    };
    int16_t mode = 0;
    int mode_count = 0;
    for (auto& [s, count] : often)
      if (count > mode_count) mode = static_cast<int16_t>(s), mode_count = count;
    const double q[] = {0.1, 0.3, 0.5, 0.7, 0.9};
    for (int i = 0; i < 5; ++i) image.conds.push_back({1 + i, quantile(q[i]), i % 2 == 0});
    image.conds.push_back({6, mode, false});
    image.conds.push_back({7, -32768, true});
    image.conds.push_back({8, 32767, true});
    for (int i = 0; i < 8; ++i) image.algos.push_back({i, i, -1, i != 6});
    image.algos.push_back({8, 1, 3, true});
    env.ready = Ready::random;
    env.ready_p = ready[round];
    book.stage(image);
    book.settle(book.swap(static_cast<int>(g.uniform(0, 9))));
    if (round == 3) {
      uint64_t s = env.now() + g.uniform(0, 100);
      env.stalls.push_back({s, s + g.uniform(300, 700)});
    }
    env.run_crossings(250);
  }
  env.finish();
  book.sweep();

  int roots = 0, roots_both = 0, nodes = 0, nodes_both = 0;
  book.both_ways(roots, roots_both, nodes, nodes_both);
  std::printf("score from %d to %d; nodes both ways %d of %d, roots %d of %d; %" PRIu64 " records, %" PRIu64
              " equal to a threshold\n",
              book.score_min, book.score_max, nodes_both, nodes, roots_both, roots, book.records_checked,
              book.equal_hits);
  env.expect(4 * roots_both >= 3 * roots, 0, "root nodes that went both ways, in quarters of all", 3 * roots,
             4 * roots_both);
  env.expect(2 * nodes_both >= nodes, 0, "nodes that went both ways, in halves of all", nodes, 2 * nodes_both);
  for (int c = 1; c <= 5; ++c) {
    auto count = book.cond_counts[c];
    env.expect(count.first >= 20 && count.second >= 20, 0,
               "crossings false and true of score condition " + std::to_string(c), 20,
               std::min(count.first, count.second));
  }
  env.expect(book.cond_counts[7].first == 0, 0, "score condition at -32768 false", 0, book.cond_counts[7].first);
  env.expect(book.equal_hits >= 5, 0, "crossings with the score equal to a threshold", 5, book.equal_hits);
  env.expect(book.records_checked >= 200, 0, "records with an own score", 200, book.records_checked);
  env.expect(book.decisions_checked >= 1200, 0, "decisions with an own score", 1200, book.decisions_checked);
  env.expect(book.record_scores.size() >= 50, 0, "distinct scores in records", 50, book.record_scores.size());
  env.expect(book.score_min == -32768, 0, "smallest score", score_bits(-32768), score_bits(book.score_min));
  env.expect(book.score_max == 32752, 0, "largest score", score_bits(32752), score_bits(book.score_max));
  env.expect(env.vetoes_held >= 10, 0, "accepts vetoed with six records held", 10, env.vetoes_held);
}

namespace {

// random trees 0 to 14 with small leaves and a constant tree 15 of the given value, whose other
// leaves hold its negation, so that the sign of the score names the tables
BdtTables offset_tables(Gen& g, const std::vector<BdtFeatures>& seen, int16_t offset) {
  BdtTables t = draw_tables(g, seen);
  for (int tree = 0; tree < kBdtTrees - 1; ++tree)
    for (auto& leaf : t.tree[tree].leaf) leaf = static_cast<int16_t>(static_cast<int>(g.uniform(0, 180)) - 90);
  t.tree[kBdtTrees - 1] = bdt_constant(offset, static_cast<int16_t>(-offset));
  return t;
}

// every node and leaf word of the shadow bank against the tables
void read_back(Env& env, const BdtTables& t, const std::string& when) {
  for (int tree = 0; tree < kBdtTrees; ++tree) {
    for (int n = 0; n < 16; ++n) {
      uint32_t want = n < kBdtNodes ? bdt_node_word(t.tree[tree].node[n]) : 0;
      ApbResult r = env.read(bdt_node_addr(tree, n));
      env.expect(!r.err && r.rdata == want, 0,
                 "BDT_NODE tree " + std::to_string(tree) + " node " + std::to_string(n) + " " + when, want, r.rdata);
    }
    for (int k = 0; k < kBdtLeaves; ++k) {
      uint32_t want = bdt_leaf_word(t.tree[tree].leaf[k]);
      ApbResult r = env.read(bdt_leaf_addr(tree, k));
      env.expect(!r.err && r.rdata == want, 0,
                 "BDT_LEAF tree " + std::to_string(tree) + " leaf " + std::to_string(k) + " " + when, want, r.rdata);
    }
  }
}

}  // namespace

// tables swapped at markers of random phase, the score of the crossing before the marker's and of the
// marker's from records; one node changed between two swaps; table accesses while the swap is pending
void test_bdt_swap(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  std::map<uint64_t, int> probes;   // grid index to round
  env.generator = [&](Event& ev, uint64_t n) {
    traffic(env, ev, 0.05);
    tau_showers(env, ev, static_cast<int>(g.uniform(0, 2)), 30, 300);
    ev.muons = {};
    if (probes.count(n)) g.muon(ev, static_cast<int>(g.uniform(0, kMuons - 1)), g.uniform(0, 79), g.uniform(0, 255),
                                g.uniform(250, 511), g.uniform(0, 15));
  };
  ScoreBook book(env);
  auto menu = [&](TablesPtr tables) {
    Image image;
    image.tables = tables;
    image.conds = {{1, 0, true}, {2, -1, false}, {3, 1, true}};
    image.algos = {{1, 0, -1, false}, {2, 1, -1, false}, {3, 2, -1, false}};
    image.other_mask = 1;
    return image;
  };
  std::vector<TablesPtr> versions;
  versions.push_back(std::make_shared<const BdtTables>(offset_tables(g, {}, 1500)));
  env.start([&] {
    standard_thresholds(env);
    env.write_cond(0, cond_count(muon, 250, 0, 127, 0, 1));
    env.write_algo(0, {0, 0, 0, 0}, kVeto, kFirstOnly, 256);
    book.stage(menu(versions.back()));
  });
  book.copied();
  env.run_crossings(30);

  struct Seen {
    bool record = false;
    int bank = -1;
    int32_t score = 0;
    BdtFeatures f{};
  };
  std::map<uint64_t, Seen> seen;
  auto base = env.on_record;
  env.on_record = [&](const RecordBeats& r, uint64_t n) {
    base(r, n);
    if (!probes.count(n)) return;
    Seen& s = seen[n];
    s.record = true;
    s.bank = static_cast<int>((r[3] >> 31) & 1u);
    s.score = static_cast<int16_t>(r[28] & 0xFFFFu);
    s.f = bdt_features(r.data(), kRecordBeats);
  };

  const int rounds = 5;
  int pending_errors = 0;
  for (int round = 0; round < rounds; ++round) {
    TablesPtr before = versions.back();
    int old_bank = 1 - env.shadow_bank();
    if (round < rounds - 1) {
      int16_t offset = static_cast<int16_t>(round % 2 ? 1500 : -1500);
      versions.push_back(std::make_shared<const BdtTables>(offset_tables(g, book.recent(), offset)));
      book.stage(menu(versions.back()));
    } else {
      // one node of the copy: the root of the constant tree now takes d = 0 and reaches leaf 7
      BdtTables changed = *before;
      changed.tree[kBdtTrees - 1].node[0] = bdt_zero_side(48 + static_cast<int>(g.uniform(0, 15)));
      book.write_node(kBdtTrees - 1, 0, changed.tree[kBdtTrees - 1].node[0]);
      versions.push_back(std::make_shared<const BdtTables>(changed));
    }
    TablesPtr after = versions.back();

    uint64_t marker_n = book.swap(static_cast<int>(g.uniform(0, 9)));
    probes[marker_n - 1] = round;
    probes[marker_n] = round;

    // table accesses from the SWAP write up to the decision of the last crossing with the old bank
    int tree = static_cast<int>(g.uniform(0, kBdtTrees - 1));
    int16_t leaf = static_cast<int16_t>(g.uniform(1, 2047));
    expect_swap_error(env, env.read(bdt_node_addr(tree, 3)), "BDT_NODE read");
    expect_swap_error(env, env.write(bdt_node_addr(tree, 0), bdt_node_word(BdtNode{0, 0})), "BDT_NODE write");
    expect_swap_error(env, env.read(bdt_leaf_addr(tree, 15)), "BDT_LEAF read");
    expect_swap_error(env, env.write(bdt_leaf_addr(kBdtTrees - 1, 15), bdt_leaf_word(leaf)), "BDT_LEAF write");
    pending_errors += 4;
    while (env.now() + 40 < env.grid(marker_n) + 80) {
      bool node = g.chance(0.5);
      uint32_t addr = node ? node_addr_any(g.uniform(0, 255)) : leaf_addr_any(g.uniform(0, 255));
      ApbResult r = g.chance(0.5) ? env.read(addr) : env.write(addr, static_cast<uint32_t>(g.rng()()) & 0x3FFFFFu);
      if (r.done < env.grid(marker_n) + 86) {
        expect_swap_error(env, r, node ? "BDT_NODE access" : "BDT_LEAF access");
        ++pending_errors;
      }
      env.run(g.uniform(0, 12));
    }
    book.settle(marker_n);

    // the crossing before the marker's has the old tables, the marker's the new ones
    env.run_crossings(10);
    for (int k = 0; k < 2; ++k) {
      uint64_t n = marker_n - 1 + static_cast<uint64_t>(k);
      const Seen& s = seen[n];
      std::string what = std::string(k ? " of the marker crossing" : " of the crossing before the marker") +
                         " in round " + std::to_string(round);
      env.expect(s.record, 0, "record" + what, 1, 0);
      if (!s.record) continue;
      const BdtTables& want = k ? *after : *before;
      const BdtTables& other = k ? *before : *after;
      int bank = k ? 1 - old_bank : old_bank;
      env.expect(s.bank == bank, 0, "bank" + what, bank, s.bank);
      env.expect(s.score == bdt_score(want, s.f), 0, "score" + what, score_bits(bdt_score(want, s.f)),
                 score_bits(s.score));
      env.expect(bdt_score(want, s.f) != bdt_score(other, s.f), 0, "tables told apart" + what, 1, 0);
    }
    env.run_crossings(g.uniform(5, 20));
  }

  // the shadow bank is a copy of the first swap's tables with the one node
  read_back(env, *versions.back(), "after the second of two swaps");
  env.run_crossings(20);
  env.finish();
  book.sweep();
  std::printf("%d table accesses ended with pslverr_o while a swap was pending; %" PRIu64 " records\n",
              pending_errors, book.records_checked);
  env.expect(book.records_checked >= 2 * rounds, 0, "records with an own score", 2 * rounds, book.records_checked);
  env.expect(pending_errors >= 4 * rounds + 20, 0, "table accesses while a swap was pending", 4 * rounds + 20,
             pending_errors);
}

// table reads and writes at every phase of the crossing under full traffic, each within 32 cycles of
// its setup phase, then the tables written this way scored after a swap
void test_bdt_table_bound(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) {
    traffic(env, ev, 0.25);
    tau_showers(env, ev, static_cast<int>(g.uniform(2, 5)), 30, 400);
    g.vertices(ev, {}, VertexPlan());
    g.random_muons(ev, 8);
  };
  ScoreBook book(env);
  env.start([&] {
    standard_thresholds(env);
    env.menu_accept_all();
    Image image;
    image.conds = {{1, 0, true}, {2, 2000, false}};
    image.algos = {{1, 0, -1, true}, {2, 1, -1, false}};
    image.other_mask = 1;
    book.stage_menu(image);
  });
  book.copied();
  env.ready = Ready::half;
  env.run_crossings(20);

  // shadow words as the specification has them read back: node word 15 reserved, leaves 12 bits
  std::array<uint32_t, 256> node{}, leaf{};
  BdtTables tables;
  std::array<int, 10> at_phase{};
  uint64_t worst = 0;
  int accesses = 0;
  for (int i = 0; i < 1500; ++i) {
    // a third back to back, the others set up at a chosen phase of the crossing
    if (i % 3) env.run_to(env.next_grid(env.now(), static_cast<int>(g.uniform(0, 9))));
    bool is_node = g.chance(0.5), write = g.chance(0.5);
    unsigned w = g.uniform(0, 255);
    int tree = static_cast<int>(w / 16), entry = static_cast<int>(w % 16);
    uint32_t addr = is_node ? node_addr_any(w) : leaf_addr_any(w);
    ApbResult r;
    if (write) {
      uint32_t value = static_cast<uint32_t>(g.rng()());
      if (is_node) value &= 0x003FFFFFu;
      r = env.write(addr, value);
      env.expect(!r.err, 0, std::string(is_node ? "BDT_NODE" : "BDT_LEAF") + " write pslverr_o", 0, 1);
      if (is_node && entry < kBdtNodes) {
        node[w] = value;
        tables.tree[tree].node[entry] = BdtNode{static_cast<uint8_t>((value >> 16) & 0x3F), static_cast<uint16_t>(value)};
        book.note_node(tree, entry, tables.tree[tree].node[entry]);
      } else if (!is_node) {
        leaf[w] = value & 0xFFFu;
        tables.tree[tree].leaf[entry] = bdt_leaf_value(value);
        book.note_leaf(tree, entry, tables.tree[tree].leaf[entry]);
      }
    } else {
      r = env.read(addr);
      uint32_t want = is_node ? node[w] : leaf[w];
      env.expect(!r.err && r.rdata == want, 0,
                 std::string(is_node ? "BDT_NODE" : "BDT_LEAF") + " word " + std::to_string(w) + " read back", want,
                 r.rdata);
    }
    uint64_t wait = r.done - r.setup;
    worst = std::max(worst, wait);
    env.expect(wait <= kTableBound, 0, "table access cycles from the setup phase", kTableBound, wait);
    ++at_phase[(r.setup - env.grid(env.grid_index(r.setup))) % 10];
    ++accesses;
  }

  // the tables written under traffic are scored from the swap on
  book.settle(book.swap(static_cast<int>(g.uniform(0, 9))));
  uint64_t before = book.records_nonzero;
  env.ready = Ready::always;
  env.run_crossings(150);
  uint64_t scored = book.records_nonzero - before;
  env.finish();
  book.sweep();
  std::printf("%d table accesses, worst %" PRIu64 " cycles from the setup phase; %" PRIu64 " records\n", accesses,
              worst, book.records_checked);
  for (int p = 0; p < 10; ++p)
    env.expect(at_phase[p] >= 50, 0, "table accesses set up at phase " + std::to_string(p), 50, at_phase[p]);
  env.expect(book.records_checked >= 50, 0, "records with an own score", 50, book.records_checked);
  env.expect(scored >= 25, 0, "records with a score other than 0 after the swap", 25, scored);
}

// a reset in mid-traffic clears the tables; a table write in the first cycle after it waits
// for the clear and lands
void test_bdt_reset(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  env.generator = [&](Event& ev, uint64_t) { rich_event(env, ev); };
  ScoreBook book(env);
  auto menu = [&](TablesPtr tables) {
    Image image;
    image.tables = tables;
    image.conds = {{1, 0, true}, {2, 1, false}};
    image.algos = {{1, 0, -1, false}, {2, 1, -1, false}};
    image.other_mask = 1;
    return image;
  };
  env.start([&] {
    standard_thresholds(env);
    env.menu_accept_all();
    book.stage(menu(std::make_shared<const BdtTables>(offset_tables(g, {}, 1000))));
  });
  book.copied();
  env.ready = Ready::half;
  env.run_crossings(60);
  uint64_t loaded = book.records_nonzero;
  env.expect(loaded >= 10, 0, "records with a score other than 0 before the reset", 10, loaded);

  env.ready = Ready::always;
  for (int round = 0; round < 2; ++round) {
    env.run(g.uniform(50, 400));
    uint64_t records_before = book.records_checked;
    env.set_reset(true);
    book.reset();
    env.run(g.uniform(2, 6));
    env.set_reset(false);
    env.run_to(env.reset_release() + 2);

    // round 0 writes a leaf 15, which every path of a cleared tree reaches; round 1 a node
    int tree = static_cast<int>(g.uniform(0, kBdtTrees - 1));
    int entry = round == 0 ? 15 : static_cast<int>(g.uniform(0, kBdtNodes - 1));
    int16_t value = static_cast<int16_t>(static_cast<int>(g.uniform(1, 2047)) * (g.chance(0.5) ? 1 : -1));
    BdtNode node{static_cast<uint8_t>(g.uniform(0, 63)), static_cast<uint16_t>(g.uniform(1, 0xFFFF))};
    ApbResult first = round == 0 ? env.write(bdt_leaf_addr(tree, entry), bdt_leaf_word(value))
                                 : env.write(bdt_node_addr(tree, entry), bdt_node_word(node));
    env.expect(first.setup == env.reset_release() + 2, 0, "table write set up in the first cycle after reset",
               env.reset_release() + 2, first.setup);
    env.expect(!first.err, 0, "table write in the first cycle after reset pslverr_o", 0, 1);
    env.expect(first.done - first.setup <= kTableBound, 0, "table write in the first cycle after reset cycles",
               kTableBound, first.done - first.setup);
    BdtTables want;
    if (round == 0) {
      want.tree[tree].leaf[entry] = value;
      book.note_leaf(tree, entry, value);
    } else {
      want.tree[tree].node[entry] = node;
      book.note_node(tree, entry, node);
    }
    read_back(env, want, "after a reset in mid-traffic, round " + std::to_string(round));

    // the menu alone in the shadow bank, then the tables of the clear and the one write scored
    uint64_t from_n = env.grid_index(env.reset_release());
    env.menu_accept_all();
    book.stage_menu(menu(nullptr));
    book.settle(book.swap(0));
    env.run_crossings(80);

    int32_t score = round == 0 ? value : 0;
    uint64_t checked = 0;
    for (size_t i = 0; i < env.records.size(); ++i)
      if (env.record_n[i] != ~0ull && env.record_n[i] > from_n) {
        ++checked;
        env.expect(env.records[i][28] == score_bits(score), 0,
                   "record beat 28 after the reset, round " + std::to_string(round), score_bits(score),
                   env.records[i][28]);
      }
    env.expect(checked >= 10, 0, "records after the reset, round " + std::to_string(round), 10, checked);
    env.expect(book.records_checked - records_before >= 10, 0, "records after the reset with an own score", 10,
               book.records_checked - records_before);
  }
  env.finish();
  book.sweep();
}

}  // namespace tb
