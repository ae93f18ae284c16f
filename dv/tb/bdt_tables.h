#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "eul_model.h"
#include "eul_regs.h"

namespace tb {

class Env;

constexpr int kBdtTrees = EUL_BDT_NUM_TREES;
constexpr int kBdtNodes = EUL_BDT_NODES;
constexpr int kBdtLeaves = EUL_BDT_LEAVES;
constexpr int kBdtFeatures = 64;
constexpr int kBdtListFeatures = EUL_BDT_NUM_FEATURES;
constexpr uint32_t kBdtNodeBase = EUL_TBL_BDT_NODE;
constexpr uint32_t kBdtLeafBase = EUL_TBL_BDT_LEAF;
constexpr int kBdtLeafMin = -2048;
constexpr int kBdtLeafMax = 2047;

struct BdtNode {
  uint8_t feature = 0;     // 0 to 63
  uint16_t threshold = 0;  // d = 1 when x[feature] >= threshold
};

struct BdtTree {
  std::array<BdtNode, kBdtNodes> node{};
  std::array<int16_t, kBdtLeaves> leaf{};   // -2048 to 2047
};

using BdtFeatures = std::array<uint16_t, kBdtFeatures>;

struct BdtTables {
  std::array<BdtTree, kBdtTrees> tree{};
};

// table words and their addresses
uint32_t bdt_node_addr(int tree, int node);
uint32_t bdt_leaf_addr(int tree, int leaf);
uint32_t bdt_node_word(const BdtNode& node);
uint32_t bdt_leaf_word(int16_t value);
int16_t bdt_leaf_value(uint32_t word);

// feature index of quantity q of entry e of sorted list L
constexpr int bdt_feature(int list, int entry, int quantity) { return 12 * list + 3 * entry + quantity; }

// evaluation at full depth
int bdt_leaf(const BdtTree& tree, const BdtFeatures& x);
int32_t bdt_score(const BdtTables& tables, const BdtFeatures& x);
std::array<int, kBdtTrees> bdt_leaves(const BdtTables& tables, const BdtFeatures& x);

// features from sorted lists or from the entry words of a record
BdtFeatures bdt_features(const eul::calc::Lists& lists);
BdtFeatures bdt_features(const uint64_t* beats, int count);
int16_t bdt_record_score(const uint64_t* beats, int count);

// tree shapes
BdtTree bdt_constant(int16_t value, int16_t other = 0);
BdtTree bdt_one_node(int feature, uint16_t threshold, int16_t below, int16_t at_or_above, int16_t other = 0);
// upper holds the 2^m - 1 nodes of levels 0 to m-1 in node order, leaves the 2^m values in the order of
// their decisions (d0 most significant); leaves a depth m tree cannot reach take other
BdtTree bdt_depth(int depth, const std::vector<BdtNode>& upper, const std::vector<int16_t>& leaves,
                  int16_t other = 0);
// leaf written for the decisions d0 to d(m-1) of a tree of depth m
int bdt_depth_leaf(int depth, unsigned decisions);
// node on a feature from 48 to 63 with a threshold above 0, which takes d = 0
BdtNode bdt_zero_side(int feature = 63);

// score condition: type 5 and the signed threshold in bits [20:5]; other carries bits for the fields
// that the condition ignores, and is placed outside bits [2:0] and [20:5]
eul::calc::CondWord bdt_cond(int threshold, const eul::calc::CondWord& other = {});

// every node and leaf word of the shadow bank through APB
void bdt_write(Env& env, const BdtTables& tables);
void bdt_write_tree(Env& env, int tree, const BdtTree& t);
// only the words in which want differs from what the shadow bank holds now
void bdt_write_diff(Env& env, const BdtTables& now, const BdtTables& want);

}  // namespace tb
