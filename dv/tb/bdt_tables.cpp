#include "bdt_tables.h"

#include <stdexcept>

#include "env.h"

namespace tb {

uint32_t bdt_node_addr(int tree, int node) { return EUL_TBL_BDT_NODE_WORD(EUL_BDT_NODE_INDEX(tree, node)); }

uint32_t bdt_leaf_addr(int tree, int leaf) { return EUL_TBL_BDT_LEAF_WORD(EUL_BDT_LEAF_INDEX(tree, leaf)); }

uint32_t bdt_node_word(const BdtNode& node) {
  return ((static_cast<uint32_t>(node.threshold) << EUL_BDT_NODE_THR_SHIFT) & EUL_BDT_NODE_THR_MASK) |
         ((static_cast<uint32_t>(node.feature) << EUL_BDT_NODE_FEATURE_SHIFT) & EUL_BDT_NODE_FEATURE_MASK);
}

uint32_t bdt_leaf_word(int16_t value) { return static_cast<uint32_t>(value) & EUL_BDT_LEAF_VALUE_MASK; }

int16_t bdt_leaf_value(uint32_t word) {
  int v = static_cast<int>(word & EUL_BDT_LEAF_VALUE_MASK);
  return static_cast<int16_t>(v >= 2048 ? v - 4096 : v);
}

int bdt_leaf(const BdtTree& tree, const BdtFeatures& x) {
  int n = 0;
  unsigned k = 0;
  for (int level = 0; level < 4; ++level) {
    const BdtNode& node = tree.node[n];
    unsigned d = x[node.feature & 0x3F] >= node.threshold ? 1u : 0u;
    k = 2 * k + d;
    n = 2 * n + 1 + static_cast<int>(d);
  }
  return static_cast<int>(k);
}

std::array<int, kBdtTrees> bdt_leaves(const BdtTables& tables, const BdtFeatures& x) {
  std::array<int, kBdtTrees> k{};
  for (int t = 0; t < kBdtTrees; ++t) k[t] = bdt_leaf(tables.tree[t], x);
  return k;
}

int32_t bdt_score(const BdtTables& tables, const BdtFeatures& x) {
  int32_t sum = 0;
  for (int t = 0; t < kBdtTrees; ++t) sum += tables.tree[t].leaf[bdt_leaf(tables.tree[t], x)];
  return sum;
}

BdtFeatures bdt_features(const eul::calc::Lists& lists) {
  BdtFeatures x{};
  for (int e = 0; e < 4; ++e) {
    auto put = [&](int list, bool valid, uint32_t q0, uint32_t q1, uint32_t q2) {
      if (!valid) return;
      x[bdt_feature(list, e, 0)] = static_cast<uint16_t>(q0);
      x[bdt_feature(list, e, 1)] = static_cast<uint16_t>(q1);
      x[bdt_feature(list, e, 2)] = static_cast<uint16_t>(q2);
    };
    const auto& eg = lists.eg[e];
    const auto& jet = lists.jet[e];
    const auto& mu = lists.mu[e];
    const auto& tau = lists.tau[e];
    put(0, eg.valid, eg.et & 0xFFFu, eg.eta, eg.phi);
    put(1, jet.valid, jet.et & 0xFFFFu, jet.eta, jet.phi);
    put(2, mu.valid, mu.pt & 0x1FFu, mu.eta, mu.phi);
    put(3, tau.valid, tau.et & 0x3FFFu, tau.eta, tau.phi);
  }
  return x;
}

namespace {

uint32_t entry_word(const uint64_t* beats, int first_beat, int entry) {
  uint64_t beat = beats[first_beat + entry / 2];
  return static_cast<uint32_t>(entry % 2 ? beat >> 32 : beat);
}

}  // namespace

BdtFeatures bdt_features(const uint64_t* beats, int count) {
  if (count < 29) throw std::runtime_error("record shorter than 29 beats");
  BdtFeatures x{};
  for (int e = 0; e < 4; ++e) {
    uint32_t eg = entry_word(beats, 5, e);
    uint32_t jet = entry_word(beats, 11, e);
    uint32_t mu = entry_word(beats, 17, e);
    uint32_t tau = entry_word(beats, 24, e);
    auto put = [&](int list, uint32_t word, uint32_t q0, uint32_t q1, uint32_t q2) {
      if (!(word >> 31)) return;
      x[bdt_feature(list, e, 0)] = static_cast<uint16_t>(q0);
      x[bdt_feature(list, e, 1)] = static_cast<uint16_t>(q1);
      x[bdt_feature(list, e, 2)] = static_cast<uint16_t>(q2);
    };
    put(0, eg, eg & 0xFFFu, (eg >> 24) & 0x1Fu, (eg >> 18) & 0x3Fu);
    put(1, jet, jet & 0xFFFFu, (jet >> 25) & 0xFu, (jet >> 20) & 0x1Fu);
    put(2, mu, mu & 0x1FFu, (mu >> 18) & 0x7Fu, (mu >> 10) & 0xFFu);
    put(3, tau, tau & 0x3FFFu, (tau >> 25) & 0xFu, (tau >> 20) & 0x1Fu);
  }
  return x;
}

int16_t bdt_record_score(const uint64_t* beats, int count) {
  if (count < 29) throw std::runtime_error("record shorter than 29 beats");
  return static_cast<int16_t>(beats[EUL_RECORD_SCORE_BEAT] & EUL_RECORD_SCORE_MASK);
}

BdtNode bdt_zero_side(int feature) {
  if (feature < kBdtListFeatures || feature >= kBdtFeatures) throw std::invalid_argument("zero-side node needs a feature from 48 to 63");
  return BdtNode{static_cast<uint8_t>(feature), 1};
}

BdtTree bdt_constant(int16_t value, int16_t other) { return bdt_depth(0, {}, {value}, other); }

BdtTree bdt_one_node(int feature, uint16_t threshold, int16_t below, int16_t at_or_above, int16_t other) {
  return bdt_depth(1, {BdtNode{static_cast<uint8_t>(feature), threshold}}, {below, at_or_above}, other);
}

int bdt_depth_leaf(int depth, unsigned decisions) {
  int k = (1 << (4 - depth)) - 1;
  for (int i = 0; i < depth; ++i) k += static_cast<int>((decisions >> (depth - 1 - i)) & 1u) << (3 - i);
  return k;
}

BdtTree bdt_depth(int depth, const std::vector<BdtNode>& upper, const std::vector<int16_t>& leaves, int16_t other) {
  if (depth < 0 || depth > 4) throw std::invalid_argument("tree depth outside 0 to 4");
  if (upper.size() != (1u << depth) - 1 || leaves.size() != (1u << depth))
    throw std::invalid_argument("tree of depth " + std::to_string(depth) + " needs 2^m - 1 nodes and 2^m leaves");
  BdtTree t;
  t.leaf.fill(other);
  // levels below the depth stay at threshold 0, so every path through them takes d = 1
  for (size_t n = 0; n < upper.size(); ++n) t.node[n] = upper[n];
  for (unsigned d = 0; d < leaves.size(); ++d) t.leaf[bdt_depth_leaf(depth, d)] = leaves[d];
  return t;
}

void bdt_write_tree(Env& env, int tree, const BdtTree& t) {
  for (int n = 0; n < kBdtNodes; ++n) env.write_ok(bdt_node_addr(tree, n), bdt_node_word(t.node[n]));
  for (int k = 0; k < kBdtLeaves; ++k) env.write_ok(bdt_leaf_addr(tree, k), bdt_leaf_word(t.leaf[k]));
}

eul::calc::CondWord bdt_cond(int threshold, const eul::calc::CondWord& other) {
  if (threshold < -32768 || threshold > 32767) throw std::invalid_argument("score threshold outside 16 bits");
  eul::calc::CondWord w = other;
  w[0] = (w[0] & ~(EUL_GDL_COND_TYPE_MASK | EUL_GDL_COND_SCORE_THR_MASK)) | EUL_GDL_COND_SCORE |
         ((static_cast<uint32_t>(threshold) << EUL_GDL_COND_SCORE_THR_SHIFT) & EUL_GDL_COND_SCORE_THR_MASK);
  return w;
}

void bdt_write_diff(Env& env, const BdtTables& now, const BdtTables& want) {
  for (int t = 0; t < kBdtTrees; ++t) {
    for (int n = 0; n < kBdtNodes; ++n)
      if (bdt_node_word(now.tree[t].node[n]) != bdt_node_word(want.tree[t].node[n]))
        env.write_ok(bdt_node_addr(t, n), bdt_node_word(want.tree[t].node[n]));
    for (int k = 0; k < kBdtLeaves; ++k)
      if (bdt_leaf_word(now.tree[t].leaf[k]) != bdt_leaf_word(want.tree[t].leaf[k]))
        env.write_ok(bdt_leaf_addr(t, k), bdt_leaf_word(want.tree[t].leaf[k]));
  }
}

void bdt_write(Env& env, const BdtTables& tables) {
  for (int t = 0; t < kBdtTrees; ++t) bdt_write_tree(env, t, tables.tree[t]);
}

}  // namespace tb
