#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"
#include SRT_HEADER

namespace {

constexpr int kNumIn = SRT_NUM_IN;
constexpr int kNumOut = SRT_NUM_OUT;
constexpr int kNumRows = SRT_NUM_ROWS;
constexpr int kItemW = SRT_ITEM_W;
constexpr int kKeyW = SRT_KEY_W;
constexpr int kOutCycle = SRT_OUT_CYCLE;
constexpr int kTagW = 15;

using Item = std::vector<bool>;  // bit i of the item

template <class W>
void put_bits(W& w, int lsb, const Item& v) {
  for (size_t i = 0; i < v.size(); ++i) {
    int b = lsb + int(i);
    if (v[i])
      w[b / 32] |= (1u << (b % 32));
    else
      w[b / 32] &= ~(1u << (b % 32));
  }
}

template <class W>
Item get_bits(const W& w, int lsb, int width) {
  Item v(width);
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v[i] = (w[b / 32] >> (b % 32)) & 1u;
  }
  return v;
}

bool item_valid(const Item& it) { return it[kItemW - 1]; }

uint64_t item_key(const Item& it) {
  uint64_t k = 0;
  for (int i = kKeyW - 1; i >= 0; --i) k = (k << 1) | uint64_t(it[i]);
  return k;
}

std::string item_hex(const Item& it) {
  std::string s;
  for (int n = (kItemW + 3) / 4 - 1; n >= 0; --n) {
    int d = 0;
    for (int b = 3; b >= 0; --b) {
      int i = 4 * n + b;
      d = (d << 1) | ((i < kItemW && it[i]) ? 1 : 0);
    }
    s += "0123456789abcdef"[d];
  }
  return s;
}

// stable sort of the valid items by descending key in input order
std::vector<Item> reference(const std::vector<std::vector<Item>>& rows) {
  std::vector<Item> all;
  for (auto& r : rows)
    for (auto& it : r)
      if (item_valid(it)) all.push_back(it);
  std::stable_sort(all.begin(), all.end(), [](const Item& a, const Item& b) { return item_key(a) > item_key(b); });
  std::vector<Item> out(kNumOut, Item(kItemW, false));
  for (int s = 0; s < kNumOut && s < int(all.size()); ++s) out[s] = all[s];
  return out;
}

struct Crossing {
  std::vector<std::vector<Item>> rows;
  uint32_t tag = 0;
  std::vector<Item> expect;
  uint64_t row0_edge = 0;
};

enum class Shape { kFull, kEqual, kEmpty, kRandom, kExtreme, kSingle, kRowMix };

class Bench {
 public:
  explicit Bench(uint64_t seed) : ctx_(new VerilatedContext), dut_(new SRT_TOP(ctx_.get())), rng_(seed) {
    ctx_->fatalOnError(false);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->in_valid_i = 0;
    dut_->eval();
    for (int i = 0; i < 4; ++i) cycle();
    dut_->rst_ni = 1;
    for (int i = 0; i < 4; ++i) cycle();
  }

  ~Bench() { dut_->final(); }

  // one edge: outputs are sampled as a receiver sees them at this edge
  void cycle() {
    dut_->eval();
    sample();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++edge_;
  }

  void drive_idle() {
    dut_->in_valid_i = 0;
    dut_->in_row_i = rng_() & 0xF;
    dut_->in_tag_i = rng_() & ((1u << kTagW) - 1);
    for (int i = 0; i < kNumIn; ++i) put_bits(dut_->in_item_i, i * kItemW, random_item(false));
  }

  void drive_row(const Crossing& x, int r) {
    dut_->in_valid_i = 1;
    dut_->in_row_i = r;
    dut_->in_tag_i = x.tag;
    for (int i = 0; i < kNumIn; ++i) put_bits(dut_->in_item_i, i * kItemW, x.rows[r][i]);
  }

  Item random_item(bool valid, uint64_t key_max = ~0ull) {
    Item it(kItemW);
    for (int i = 0; i < kItemW; ++i) it[i] = rng_() & 1u;
    it[kItemW - 1] = valid;
    uint64_t lim = (kKeyW >= 64) ? ~0ull : ((1ull << kKeyW) - 1);
    uint64_t key = rng_() % (std::min(lim, key_max) + 1);
    for (int i = 0; i < kKeyW; ++i) it[i] = (key >> i) & 1u;
    return it;
  }

  Crossing make(Shape shape) {
    Crossing x;
    x.tag = rng_() & ((1u << kTagW) - 1);
    x.rows.assign(kNumRows, std::vector<Item>(kNumIn));
    uint64_t kmax = (1ull << kKeyW) - 1;
    int single_row = rng_() % kNumRows, single_slot = rng_() % kNumIn;
    for (int r = 0; r < kNumRows; ++r) {
      int row_kind = rng_() % 4;
      for (int i = 0; i < kNumIn; ++i) {
        Item it;
        switch (shape) {
          case Shape::kFull:
            it = random_item(true);
            break;
          case Shape::kEqual:
            it = random_item(rng_() % 8 != 0, 2);
            break;
          case Shape::kEmpty:
            it = random_item(false);
            break;
          case Shape::kRandom:
            it = random_item(rng_() % 3 == 0);
            break;
          case Shape::kExtreme: {
            it = random_item(rng_() % 4 != 0);
            uint64_t key = (rng_() & 1) ? kmax : 0;
            for (int b = 0; b < kKeyW; ++b) it[b] = (key >> b) & 1u;
            break;
          }
          case Shape::kSingle:
            it = random_item(r == single_row && i == single_slot);
            break;
          // rows that are full, empty, sparse or of a few keys
          case Shape::kRowMix:
            if (row_kind == 0)
              it = random_item(true);
            else if (row_kind == 1)
              it = random_item(false);
            else if (row_kind == 2)
              it = random_item(rng_() % 6 == 0);
            else
              it = random_item(true, 3);
            break;
        }
        x.rows[r][i] = it;
      }
    }
    x.expect = reference(x.rows);
    return x;
  }

  // runs the crossings back to back, with gap idle cycles between them
  std::string run(const std::vector<Crossing>& in, int gap) {
    xs_ = in;
    next_check_ = 0;
    held_valid_ = false;
    err_.clear();
    int errors_before = ctx_->errorCount();
    for (auto& x : xs_) {
      for (int r = 0; r < kNumRows; ++r) {
        drive_row(x, r);
        if (r == 0) {
          x.row0_edge = edge_;
          pending_.push_back(&x);
        }
        cycle();
      }
      // crossings start every ten cycles
      for (int g = 0; g < gap + 10 - kNumRows; ++g) {
        drive_idle();
        cycle();
      }
    }
    drive_idle();
    for (int i = 0; i < kOutCycle + 12; ++i) cycle();
    if (err_.empty() && next_check_ != xs_.size()) err_ = "missing output pulses";
    if (err_.empty() && ctx_->errorCount() != errors_before) err_ = "assertion failed in the design";
    pending_.clear();
    return err_;
  }

 private:
  void sample() {
    bool valid = dut_->out_valid_o;
    std::vector<Item> got(kNumOut);
    for (int s = 0; s < kNumOut; ++s) got[s] = get_bits(dut_->out_item_o, s * kItemW, kItemW);
    // pulse due at this edge
    const Crossing* due = nullptr;
    if (!pending_.empty() && pending_.front()->row0_edge + kOutCycle == edge_) {
      due = pending_.front();
      pending_.erase(pending_.begin());
    }
    if (!err_.empty()) return;
    char buf[256];
    if (valid && !due) {
      std::snprintf(buf, sizeof buf, "out_valid_o high at edge %llu with no list due",
                    (unsigned long long)edge_);
      err_ = buf;
      return;
    }
    if (!valid && due) {
      std::snprintf(buf, sizeof buf, "out_valid_o low at edge %llu, row 0 at edge %llu plus %d",
                    (unsigned long long)edge_, (unsigned long long)due->row0_edge, kOutCycle);
      err_ = buf;
      return;
    }
    if (due) {
      held_ = due->expect;
      held_valid_ = true;
      ++next_check_;
      if (dut_->out_tag_o != due->tag) {
        std::snprintf(buf, sizeof buf, "crossing %zu tag expected %x got %x", next_check_ - 1, due->tag,
                      unsigned(dut_->out_tag_o));
        err_ = buf;
        return;
      }
    }
    // the list is checked at its pulse and while it is held
    if (held_valid_) {
      for (int s = 0; s < kNumOut; ++s) {
        if (got[s] != held_[s]) {
          std::snprintf(buf, sizeof buf, "crossing %zu edge %llu entry %d expected %s got %s", next_check_ - 1,
                        (unsigned long long)edge_, s, item_hex(held_[s]).c_str(), item_hex(got[s]).c_str());
          err_ = buf;
          return;
        }
      }
    }
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<SRT_TOP> dut_;
  std::mt19937_64 rng_;
  uint64_t edge_ = 0;
  std::vector<Crossing> xs_;
  std::vector<const Crossing*> pending_;
  std::vector<Item> held_;
  bool held_valid_ = false;
  size_t next_check_ = 0;
  std::string err_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + std::strlen("+seed="), nullptr, 10);
  Bench bench(seed);
  int failed = 0;

  struct Case {
    const char* name;
    std::vector<Shape> shapes;
    int crossings;
    int gap;
  };
  const std::vector<Case> cases = {
      {"full", {Shape::kFull}, 40, 0},
      {"equal_keys", {Shape::kEqual}, 40, 0},
      {"empty", {Shape::kEmpty}, 10, 0},
      {"single", {Shape::kSingle}, 30, 0},
      {"extreme_keys", {Shape::kExtreme}, 30, 0},
      {"random", {Shape::kRandom}, 200, 0},
      {"row_mix", {Shape::kRowMix}, 200, 0},
      {"mixed_back_to_back", {Shape::kFull, Shape::kEmpty, Shape::kEqual, Shape::kRandom, Shape::kSingle}, 200, 0},
      {"gaps", {Shape::kRandom, Shape::kFull, Shape::kEqual}, 60, 7},
  };

  for (auto& c : cases) {
    std::vector<Crossing> xs;
    for (int n = 0; n < c.crossings; ++n) xs.push_back(bench.make(c.shapes[n % c.shapes.size()]));
    std::string err = bench.run(xs, c.gap);
    std::string name = std::string(SRT_NAME) + "_" + c.name;
    if (err.empty()) {
      std::printf("TEST %s PASS\n", name.c_str());
    } else {
      std::printf("TEST %s FAIL %s\n", name.c_str(), err.c_str());
      ++failed;
    }
  }
  return failed ? 1 : 0;
}
