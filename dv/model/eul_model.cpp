#include "eul_model.h"

#include <algorithm>

namespace eul {

namespace {

constexpr uint64_t kNever = ~0ull;
constexpr uint32_t kId = 0x45554C31u;
constexpr int kHistory = 64;
constexpr uint32_t kRateBase = 0x8000;

struct RegInfo {
  uint32_t mask;
  uint32_t reset;
};

bool bank_info(uint32_t off, RegInfo& info) {
  auto in = [&](uint32_t base, int n) { return off >= base && off < base + 4u * n && (off - base) % 4 == 0; };
  if (off == 0x000) info = {0xFF, 4};
  else if (in(0x004, 20)) info = {0xFFFF, 0x4040};
  else if (off == 0x060) info = {0x3FF, 8};
  else if (off == 0x064) info = {0xFFFF, 0x1008};
  else if (off == 0x080) info = {0xFFFF, 16};
  else if (in(0x084, 4)) info = {0xFFFFFFFF, 0};
  else if (off == 0x0A0) info = {0xFFFF, 16};
  else if (in(0x0C0, 32)) info = {0xFFFFFFFF, 0xFFFFFFFF};
  else if (off == 0x140) info = {0x0003FF7F, 0x0404};
  else if (off == 0x144) info = {0xFFFF, 0x2008};
  else if (off == 0x148) info = {0xDF0303FF, 0x020003FF};
  else if (off == 0x14C) info = {0xFF03FF7F, 0x10000808};
  else if (in(0x160, 4)) info = {0x1FF, 0x1FF};
  else if (off == 0x170) info = {0xFF7F, 0x0202};
  else if (off == 0x174) info = {0xFFFF, 64};
  else if (in(0x180, 2)) info = {0xFFFFFFFF, 0};
  else if (in(0x1A0, 4)) info = {0x00FF01FF, 0};
  else if (off == 0x1C0) info = {0x1FFF, 16};
  else if (off == 0x1C4) info = {0xFF, 16};
  else return false;
  return true;
}

// table number and word index of a table address, -1 when unmapped
int table_of(uint32_t addr, uint32_t& word) {
  struct T {
    uint32_t base;
    uint32_t words;
  };
  const T tables[6] = {{0x4000, 80},  {0x4800, 320},       {0x6000, 1024},
                       {0x7000, 256}, {kBdtNodeBase, 256}, {kBdtLeafBase, 256}};
  for (int i = 0; i < 6; ++i)
    if (addr >= tables[i].base && addr < tables[i].base + 4 * tables[i].words) {
      word = (addr - tables[i].base) / 4;
      return i;
    }
  return -1;
}

uint32_t table_mask(int table, uint32_t word) {
  // reserved condition bits [55:54], [95:94] and [127:126], and words 6 and 7
  static const uint32_t cond[8] = {0xFFFFFFFF, 0xFF3FFFFF, 0x3FFFFFFF, 0x3FFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0, 0};
  switch (table) {
    case 1: return 0xFFFF;
    case 2: return cond[word % 8];
    case 3: {
      static const uint32_t m[4] = {0x7F7F7F7F, 0x7F, 0xFFFFFFFF, 0xFFFFFF};
      return m[word % 4];
    }
    // node 15 of every tree is reserved
    case 4: return word % kTreeWords == kTreeNodes ? 0 : 0x3FFFFF;
    case 5: return 0xFFF;
    default: return 0xFFFFFFFF;
  }
}

uint32_t byte_mask(uint8_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; ++b)
    if ((strb >> b) & 1) m |= 0xFFu << (8 * b);
  return m;
}

// bits above the highest differing bit, for counters that may or may not have stepped
uint32_t prefix_mask(uint32_t a, uint32_t b) {
  uint32_t d = a ^ b;
  if (!d) return 0xFFFFFFFFu;
  int top = 31;
  while (!((d >> top) & 1)) --top;
  return top == 31 ? 0 : ~((2u << top) - 1);
}

uint32_t& table_ref(Bank& b, int table, uint32_t word) {
  switch (table) {
    case 0: return b.cal_mask[word];
    case 1: return b.cal_pu[word];
    case 2: return b.gdl_cond[word];
    case 3: return b.gdl_algo[word];
    case 4: return b.bdt_node[word];
    default: return b.bdt_leaf[word];
  }
}

uint32_t table_val(const Bank& b, int table, uint32_t word) { return table_ref(const_cast<Bank&>(b), table, word); }

}  // namespace

uint32_t bank_reg_mask(uint32_t off) {
  RegInfo i;
  return bank_info(off, i) ? i.mask : 0;
}

uint32_t bank_reg_reset(uint32_t off) {
  RegInfo i;
  return bank_info(off, i) ? i.reset : 0;
}

uint32_t bdt_node_addr(int tree, int node) { return kBdtNodeBase + 4u * uint32_t(kTreeWords * tree + node); }

uint32_t bdt_leaf_addr(int tree, int leaf) { return kBdtLeafBase + 4u * uint32_t(kTreeWords * tree + leaf); }

uint32_t bdt_node_word(const calc::TreeNode& node) { return (uint32_t(node.feature & 63) << 16) | node.thr; }

uint32_t bdt_leaf_word(int value) { return uint32_t(value) & 0xFFF; }

std::vector<std::pair<uint32_t, uint32_t>> bdt_writes(const calc::Forest& trees) {
  std::vector<std::pair<uint32_t, uint32_t>> w;
  for (int t = 0; t < kTrees; ++t) {
    for (int n = 0; n < kTreeNodes; ++n) w.push_back({bdt_node_addr(t, n), bdt_node_word(trees[t].node[n])});
    for (int k = 0; k < kTreeLeaves; ++k) w.push_back({bdt_leaf_addr(t, k), bdt_leaf_word(trees[t].leaf[k])});
  }
  return w;
}

// bank

void Bank::reset() {
  reg.clear();
  for (uint32_t off = 0; off < 0x200; off += 4) {
    RegInfo i;
    if (bank_info(off, i)) reg[off] = i.reset;
  }
  cal_mask.fill(0);
  cal_pu.fill(0);
  gdl_cond.fill(0);
  gdl_algo.fill(0);
  bdt_node.fill(0);
  bdt_leaf.fill(0);
  decode();
}

void Bank::set(uint32_t off, uint32_t value) {
  reg[off] = value;
  decode();
}

void Bank::decode() {
  tau.seed_thr = uint16_t(get(0x1C0) & 0x1FFF);
  tau.iso_frac = uint8_t(get(0x1C4));
}

uint32_t Bank::get(uint32_t off) const {
  auto it = reg.find(off);
  return it == reg.end() ? 0 : it->second;
}

calc::CalConfig Bank::cal() const {
  calc::CalConfig c;
  c.occ_thr = uint8_t(get(0x000));
  for (int r = 0; r < kRings; ++r) {
    uint32_t g = get(0x004 + 4 * r);
    c.em_gain[r] = uint8_t(g);
    c.had_gain[r] = uint8_t(g >> 8);
    for (int b = 0; b < kPuBins; ++b) {
      uint32_t w = cal_pu[16 * r + b];
      c.pu_em[r][b] = uint8_t(w);
      c.pu_had[r][b] = uint8_t(w >> 8);
    }
  }
  for (int k = 0; k < kRows; ++k)
    for (int q = 0; q < 8; ++q) {
      uint32_t w = cal_mask[8 * k + q];
      for (int i = 0; i < 8; ++i)
        for (int p = 0; p < 2; ++p) {
          c.dead[2 * k + p][8 * q + i] = (w >> (4 * i + 2 * p)) & 1;
          c.hot[2 * k + p][8 * q + i] = (w >> (4 * i + 2 * p + 1)) & 1;
        }
    }
  return c;
}

calc::EgcConfig Bank::egc() const {
  calc::EgcConfig c;
  c.seed_thr = uint16_t(get(0x060) & 0x3FF);
  c.had_frac = uint8_t(get(0x064));
  c.iso_frac = uint8_t(get(0x064) >> 8);
  return c;
}

calc::JetConfig Bank::jet() const {
  calc::JetConfig c;
  c.thr = uint16_t(get(0x080));
  for (int q = 0; q < 4; ++q)
    for (int b = 0; b < 4; ++b) c.density[4 * q + b] = uint8_t(get(0x084 + 4 * q) >> (8 * b));
  return c;
}

calc::SumConfig Bank::sum() const {
  calc::SumConfig c;
  c.ht_jet_thr = uint16_t(get(0x0A0));
  for (int t = 0; t < 8; ++t) {
    c.et_thr[t] = get(0x0C0 + 4 * t);
    c.ht_thr[t] = get(0x0E0 + 4 * t);
    c.met2_thr[t] = get(0x100 + 4 * t);
    c.mht2_thr[t] = get(0x120 + 4 * t);
  }
  return c;
}

calc::TrkConfig Bank::trk() const {
  calc::TrkConfig c;
  uint32_t w = get(0x140), r = get(0x144), v = get(0x148), i = get(0x14C);
  c.deta = uint8_t(w & 0x7F);
  c.dphi = uint8_t(w >> 8);
  c.qmin = uint8_t((w >> 16) & 3);
  c.ratio_lo = uint8_t(r);
  c.ratio_hi = uint8_t(r >> 8);
  c.vtx_pt_max = uint16_t(v & 0x3FF);
  c.vtx_qmin = uint8_t((v >> 16) & 3);
  c.vtx_dz = uint8_t((v >> 24) & 31);
  c.assoc_match = (v >> 30) & 1;
  c.assoc_iso = (v >> 31) & 1;
  c.iso_deta = uint8_t(i & 0x7F);
  c.iso_dphi = uint8_t(i >> 8);
  c.iso_qmin = uint8_t((i >> 16) & 3);
  c.iso_frac = uint8_t(i >> 24);
  return c;
}

calc::MuonConfig Bank::muo() const {
  calc::MuonConfig c;
  for (int t = 0; t < 4; ++t) c.pt_thr[t] = uint16_t(get(0x160 + 4 * t) & 0x1FF);
  c.dup_deta = uint8_t(get(0x170) & 0x7F);
  c.dup_dphi = uint8_t(get(0x170) >> 8);
  c.iso_thr = uint16_t(get(0x174));
  return c;
}

std::array<calc::CondWord, kNumConds> Bank::conds() const {
  std::array<calc::CondWord, kNumConds> c{};
  for (int i = 0; i < kNumConds; ++i)
    for (int j = 0; j < kCondWords; ++j) c[i][j] = gdl_cond[8 * i + j];
  return c;
}

calc::AlgoConfig Bank::algo(int a) const {
  calc::AlgoConfig c;
  uint32_t w0 = gdl_algo[4 * a];
  for (int k = 0; k < 4; ++k) c.cond[k] = uint8_t((w0 >> (8 * k)) & 0x7F);
  c.veto = uint8_t(gdl_algo[4 * a + 1] & 0x7F);
  c.truth = gdl_algo[4 * a + 2];
  c.prescale = gdl_algo[4 * a + 3] & 0xFFFFFF;
  return c;
}

calc::Forest Bank::forest() const {
  calc::Forest f;
  for (int t = 0; t < kTrees; ++t) {
    for (int n = 0; n < kTreeNodes; ++n) {
      uint32_t w = bdt_node[kTreeWords * t + n];
      f[t].node[n] = {uint8_t((w >> 16) & 63), uint16_t(w)};
    }
    for (int k = 0; k < kTreeLeaves; ++k) {
      int v = int(bdt_leaf[kTreeWords * t + k] & 0xFFF);
      f[t].leaf[k] = int16_t(v >= 0x800 ? v - 0x1000 : v);
    }
  }
  return f;
}

uint64_t Bank::gdl_mask() const { return uint64_t(get(0x180)) | (uint64_t(get(0x184)) << 32); }

// model

Model::Model() { reset_all(); }

void Model::reset_all() {
  active_ = false;
  started_ = false;
  next_start_ = 0;
  n_xing_ = 0;
  xnum_ = 0;
  orbit_ = 0;
  prev_orbit_ = prev_resync_ = false;
  marker_pend_ = resync_pend_ = false;
  trig_prev_ = false;
  blocked_ = false;
  block_until_ = 0;
  drops_.clear();
  aligned_ = ready_ = ready_prev_ = false;
  lanes_.fill(LaneState{});
  cand_.fill(Cand{});
  lane_en_.fill(true);
  lane_en_read_.fill(true);
  en_pend_.clear();
  clr_pend_.clear();
  banks_[0].reset();
  banks_[1].reset();
  active_bank_ = 0;
  swap_req_ = swap_pending_ = swap_flipped_ = false;
  swap_window_ = {0, 0};
  tags_.clear();
  history_.clear();
  pending_.clear();
  // records not yet sent and decisions not yet out are lost
  records.clear();
  decisions.clear();
  acc_.fill(0);
  rate_pre_.fill(0);
  rate_post_.fill(0);
  rate_log_.clear();
  ps_clear_at_.clear();
  cnt_clear_at_.clear();
  err_clear_at_.clear();
  event_cnt_ = dead_cnt_ = 0;
  accept_hist_.clear();
  held_ = 0;
  accepted_ = done_ = 0;
  early_ = Visible{};
  late_ = Visible{};
  events_.clear();
  spy_reset();
}

void Model::post(uint64_t early, uint64_t late, std::function<void(Visible&)> fn) {
  events_.push_back(Event{early, std::max(early, late), std::move(fn)});
  apply_events();
}

// the early view takes a change from its earliest cycle, the late view one cycle after its latest,
// because a read completing at edge t may return the register as it stood in cycle t - 1
void Model::apply_events() {
  for (auto& e : events_) {
    if (!e.done_early && e.early <= cycle_) {
      e.fn(early_);
      e.done_early = true;
    }
    if (!e.done_late && e.late + 1 <= cycle_) {
      e.fn(late_);
      e.done_late = true;
    }
  }
  events_.erase(std::remove_if(events_.begin(), events_.end(), [](const Event& e) { return e.done_early && e.done_late; }),
                events_.end());
}

uint64_t Model::hist_word(int l, uint64_t t) const { return hist_[l].word[t % 32]; }
bool Model::hist_valid(int l, uint64_t t) const { return hist_[l].valid[t % 32]; }

const Tag* Model::tag_at(uint64_t t) const {
  for (auto it = tags_.rbegin(); it != tags_.rend(); ++it)
    if (it->start <= t) return &*it;
  return nullptr;
}

const Tag* Model::tag_started(uint64_t t) const {
  for (auto it = tags_.rbegin(); it != tags_.rend(); ++it) {
    if (it->start == t) return &*it;
    if (it->start < t) break;
  }
  return nullptr;
}

CrossingResult* Model::find(uint64_t index) {
  for (auto it = history_.rbegin(); it != history_.rend(); ++it)
    if (it->tag.index == index) return &*it;
  return nullptr;
}

const CrossingResult* Model::crossing(uint64_t index) const {
  return const_cast<Model*>(this)->find(index);
}

void Model::step(const Pins& p) {
  cycle_ = stepped_ ? cycle_ + 1 : 0;
  stepped_ = true;

  // reset synchronizer
  if (!p.rst_n) {
    reset_all();
    rst_high_ = 0;
    spy_snapshot();
    return;
  }
  if (rst_high_ < 2) {
    ++rst_high_;
    spy_snapshot();
    return;
  }
  if (!active_) {
    active_ = true;
    first_active_ = cycle_;
    clear_latest_ = cycle_ + kClearCycles;
    post(cycle_, clear_latest_, [](Visible& v) { v.clearing = false; });
    spy_clear_min_ = cycle_;
    spy_clear_latest_ = cycle_ + kSpyClearCycles;
  }

  // spy arming
  if (cycle_ == spy_arm_at_) {
    spy_arm_at_ = kNever;
    spy_ = SpyStatus{};
    spy_.state = SpyState::armed;
    spy_run_.clear();
    spy_orbit_index_ = kNever;
    spy_disarm_done_ = kNever;
  }

  // delayed control actions
  while (!ps_clear_at_.empty() && ps_clear_at_.front() <= cycle_) {
    ps_clear_at_.pop_front();
    acc_.fill(0);
  }
  // counters restart with the decision made in this cycle, whose L1A is issued in the next
  while (!cnt_clear_at_.empty() && cnt_clear_at_.front() <= cycle_) {
    cnt_clear_at_.pop_front();
    event_cnt_ = dead_cnt_ = 0;
    rate_pre_.fill(0);
    rate_post_.fill(0);
    rate_log_.clear();
    post(cycle_, cycle_ + 1, [](Visible& v) { v.event_cnt = v.dead_cnt = 0; });
  }
  while (!err_clear_at_.empty() && err_clear_at_.front() <= cycle_) {
    err_clear_at_.pop_front();
    for (auto& s : lanes_) s.err_count = 0;
    post(cycle_, cycle_, [](Visible& v) { v.err_count.fill(0); });
  }

  // link ready from the state of the cycle before
  ready_prev_ = ready_;
  bool ready = aligned_;
  for (int l = 0; l < kNumLanes && ready; ++l)
    if (lane_en_[l] && !lanes_[l].locked) ready = false;
  ready_ = ready;
  if (ready_ != ready_prev_) post(cycle_, cycle_, [ready](Visible& v) { v.link_ready = ready; });

  // swap copy and pending clear
  if (swap_flipped_) {
    if (cycle_ == swap_window_.first) {
      swap_saved_ = banks_[active_bank_ ^ 1];
      banks_[active_bank_ ^ 1] = banks_[active_bank_];
    }
    // pending stays set through the last cycle of the window, in which either response is allowed
    if (cycle_ == swap_window_.second + 1) swap_pending_ = false;
    if (cycle_ > swap_window_.second + 1) {
      swap_flipped_ = false;
      swap_window_ = {0, 0};
    }
  }

  // marker, resync and strobe
  bool orbit_edge = p.orbit && !prev_orbit_;
  bool resync_edge = p.resync && !prev_resync_;
  prev_orbit_ = p.orbit;
  prev_resync_ = p.resync;
  bool is_start = started_ ? cycle_ == next_start_ : p.strobe;
  if (started_ && p.strobe != is_start) post(cycle_, cycle_, [](Visible& v) { v.events |= 4; });
  if (orbit_edge) {
    marker_pend_ = true;
    if (!is_start) post(cycle_, cycle_, [](Visible& v) { v.events |= 1; });
  }
  if (resync_edge) {
    resync_pend_ = true;
    if (!is_start) post(cycle_, cycle_, [](Visible& v) { v.events |= 2; });
  }

  // lock drop of a resync, ahead of the word-0 read of its crossing
  while (!drops_.empty() && drops_.front() <= cycle_) {
    drops_.pop_front();
    drop_locks();
  }

  if (is_start) start_crossing();

  for (int l = 0; l < kNumLanes; ++l) lane_cycle(l, p);

  read_words();

  // decisions
  while (!pending_.empty()) {
    CrossingResult* x = find(pending_.front());
    if (!x) {
      pending_.pop_front();
      continue;
    }
    if (x->tag.start + kLatency - 1 != cycle_) break;
    pending_.pop_front();
    decide(*x, p);
  }

  apply_events();
  spy_snapshot();
}

void Model::start_crossing() {
  uint64_t t = cycle_;
  bool marker = marker_pend_, resync = resync_pend_;
  marker_pend_ = resync_pend_ = false;

  if (!started_) {
    started_ = true;
    xnum_ = 0;
  } else {
    xnum_ = uint16_t((xnum_ + 1) & 0xFFF);
  }
  if (marker) {
    xnum_ = 0;
    ++orbit_;
  }
  next_start_ = t + kXingCycles;

  // bank swap at a marker crossing
  if (marker && swap_req_ && t >= swap_req_cycle_ + 2) {
    swap_req_ = false;
    active_bank_ ^= 1;
    swap_flipped_ = true;
    swap_flip_at_ = t;
    swap_window_ = {t + kLatency - 10, t + kLatency + 50};
    int b = active_bank_;
    post(t, t, [b](Visible& v) { v.active_bank = b; });
    post(swap_window_.first, swap_window_.second, [](Visible& v) { v.swap_pending = false; });
  }

  Tag tag;
  tag.index = n_xing_++;
  tag.start = t;
  tag.xnum = xnum_;
  tag.first = marker;
  tag.bank = active_bank_;
  tag.orbit = orbit_;
  tag.resync = resync;

  // trigger enable; readiness seen before a pending lock drop does not count
  bool ready_ok = ready_prev_ && !(blocked_ && t - 1 <= block_until_);
  bool clear_ok = t >= 1 && t - 1 >= clear_latest_;
  bool open = false;
  if (resync) {
    tag.trig_en = false;
  } else if (trig_prev_) {
    tag.trig_en = true;
  } else {
    tag.trig_en = ready_ok && clear_ok;
    open = ready_ok && !clear_ok;
  }
  trig_prev_ = tag.trig_en;
  if (resync) {
    drops_.push_back(t + 14);
    blocked_ = true;
    block_until_ = t + 14;
  }
  if (marker) {
    aligned_ = true;
    for (auto& lane : lanes_) lane.bad_phases = 0;
  }

  tags_.push_back(tag);
  while (tags_.size() > kHistory) tags_.pop_front();
  CrossingResult x;
  x.tag = tag;
  x.decision.trig_en_open = open;
  history_.push_back(std::move(x));
  while (history_.size() > kHistory) history_.pop_front();
  pending_.push_back(tag.index);

  uint16_t xn = xnum_;
  uint32_t orb = orbit_;
  bool te = tag.trig_en;
  post(t, t + 2, [xn, orb, te](Visible& v) {
    v.xing = xn;
    v.orbit = orb;
    v.trig_en = te;
  });
}

void Model::drop_locks() {
  uint64_t t = cycle_;
  aligned_ = false;
  for (int l = 0; l < kNumLanes; ++l) {
    LaneState& s = lanes_[l];
    s.locked = false;
    s.masked = false;
    s.sticky = false;
    s.bad_phases = 0;
    s.hunting = false;
    s.mask_from = kNever;
    cand_[l] = Cand{};
  }
  post(t, t, [](Visible& v) {
    v.locked.fill(false);
    v.masked.fill(false);
    v.sticky.fill(false);
  });
}

void Model::lane_cycle(int l, const Pins& p) {
  uint64_t t = cycle_;
  hist_[l].word[t % 32] = p.lane_word[l] & 0x7FFFFFFFFull;
  hist_[l].valid[t % 32] = p.lane_valid[l];

  LaneState& s = lanes_[l];
  Cand& c = cand_[l];
  if (s.locked) {
    frame_check(l);
    return;
  }

  if (c.lock_pend && t == c.lock_at) {
    s.locked = true;
    s.skew = c.skew;
    s.part_from = c.part_from;
    s.bad_phases = 0;
    s.hunting = false;
    c = Cand{};
    uint8_t sk = uint8_t(s.skew);
    post(t, t, [l, sk](Visible& v) {
      v.locked[l] = true;
      v.skew[l] = sk;
    });
    return;
  }

  if (c.active) {
    if (t == c.start + 9) evaluate_candidate(l);
    return;
  }

  const Tag* now = tag_at(t);
  if (!aligned_ || !now) return;
  int phase = int(t - now->start);
  bool start_flag = (hist_word(l, t) >> 32) & 1;
  if (p.lane_valid[l] && start_flag && !((s.bad_phases >> phase) & 1)) {
    c.active = true;
    c.start = t;
    s.hunting = true;
    s.cand_start = t;
  }
}

void Model::evaluate_candidate(int l) {
  LaneState& s = lanes_[l];
  Cand& c = cand_[l];
  c.active = false;
  s.hunting = false;

  std::array<uint64_t, kRows> w{};
  bool valid = true;
  for (int k = 0; k < kRows; ++k) {
    w[k] = hist_word(l, c.start + k);
    valid = valid && hist_valid(l, c.start + k);
  }
  uint32_t side = calc::frame_side(w);
  bool crc_ok = calc::frame_crc(w) == uint16_t(side >> 14);
  uint16_t x = uint16_t((side >> 1) & 0xFFF);

  auto tag_before = [&](const Tag& tag) -> const Tag* {
    for (auto& other : tags_)
      if (other.index + 1 == tag.index) return &other;
    return nullptr;
  };
  auto previous_number = [&](const Tag& tag) -> int {
    if (!lock_uses_previous_tag) return (tag.xnum + 4095) & 0xFFF;
    const Tag* before = tag_before(tag);
    return before ? before->xnum : -1;
  };
  const Tag* ct = tag_at(c.start);
  int phase = ct ? int(c.start - ct->start) : 0;
  bool pass = false;
  int skew = 0;
  uint64_t part_from = 0;
  // A frame with the number shared by C and the crossing before it fails at phases 0 to 2 and leaves its
  // phase unmarked, because it fits skew p as well as p + 10.
  const Tag* before = ct ? tag_before(*ct) : nullptr;
  bool twin = before && before->xnum == ct->xnum && x == ct->xnum && phase <= 2;
  if (ct && valid && crc_ok && !twin) {
    if (x == ct->xnum) {
      pass = true;
      skew = phase;
      part_from = ct->index + 1;
    } else if (x == previous_number(*ct) && phase + 10 <= 12) {
      pass = true;
      skew = phase + 10;
      part_from = ct->index;
    }
  }

  if (pass) {
    c.lock_pend = true;
    c.lock_at = c.start + 11;
    c.skew = skew;
    c.part_from = part_from;
  } else if (!(valid && crc_ok)) {
    // a good frame of a crossing outside the window keeps its phase
    s.bad_phases |= uint16_t(1u << phase);
    if (s.bad_phases == 0x3FF) s.bad_phases = 0;
  }
}

void Model::frame_check(int l) {
  LaneState& s = lanes_[l];
  uint64_t t = cycle_;
  if (t < uint64_t(s.skew) + 9) return;
  const Tag* tag = tag_started(t - s.skew - 9);
  if (!tag || tag->index < s.part_from) return;

  uint64_t t0 = tag->start + s.skew;
  std::array<uint64_t, kRows> w{};
  bool valid = true;
  for (int k = 0; k < kRows; ++k) {
    w[k] = hist_word(l, t0 + k);
    valid = valid && hist_valid(l, t0 + k);
  }
  uint32_t side = calc::frame_side(w);
  bool ok = (side & 1) && valid && uint16_t((side >> 1) & 0xFFF) == tag->xnum &&
            calc::frame_crc(w) == uint16_t(side >> 14);
  if (ok) return;

  CrossingResult* x = find(tag->index);
  if (x) x->lane_err[l] = true;
  if (s.err_count < 0xFFFF) ++s.err_count;
  s.sticky = true;
  s.masked = true;
  s.mask_from = std::min(s.mask_from, tag->index + 1);
  s.err_cycle = t;
  uint16_t cnt = s.err_count;
  post(t, t + 4, [l, cnt](Visible& v) {
    v.sticky[l] = true;
    v.masked[l] = true;
    v.err_count[l] = cnt;
  });
}

void Model::read_words() {
  uint64_t t = cycle_;
  for (uint64_t index : pending_) {
    CrossingResult* x = find(index);
    if (!x || t < x->tag.start + 14 || t > x->tag.start + 23) continue;
    int k = int(t - x->tag.start - 14);

    if (k == 0) {
      while (!en_pend_.empty() && en_pend_.front().first <= t) {
        lane_en_read_ = en_pend_.front().second;
        en_pend_.pop_front();
      }
      while (!clr_pend_.empty() && clr_pend_.front().first <= t) {
        auto bits = clr_pend_.front().second;
        clr_pend_.pop_front();
        for (int l = 0; l < kNumLanes; ++l) {
          if (!bits[l] || lanes_[l].err_cycle == t) continue;
          lanes_[l].sticky = false;
          lanes_[l].masked = false;
          lanes_[l].mask_from = kNever;
          post(t, t, [l](Visible& v) {
            v.sticky[l] = false;
            v.masked[l] = false;
          });
        }
      }
      for (int l = 0; l < kNumLanes; ++l) {
        const LaneState& s = lanes_[l];
        x->taking_part[l] = lane_en_read_[l] && s.locked && s.part_from <= index && s.mask_from > index;
      }
      x->part_used = x->taking_part;
      spy_boundary(*x);
    }

    for (int l = 0; l < kNumLanes; ++l) {
      x->lane_word[l][k] = hist_word(l, x->tag.start + lanes_[l].skew + k);
      uint32_t w = 0;
      if (x->playback[l])
        w = x->part_used[l] ? uint32_t(spy_rows_[kRows * x->spy_slot + k][l]) : 0;
      else if (x->taking_part[l])
        w = uint32_t(x->lane_word[l][k]);
      x->payload[l][k] = w;
    }
    spy_read(*x, k);
    if (k == 9) evaluate(*x);
  }
}

void Model::evaluate(CrossingResult& x) {
  const Bank& b = banks_[x.tag.bank];

  for (int c = 0; c < kCalLanes; ++c)
    for (int k = 0; k < kRows; ++k) {
      uint32_t w = x.payload[c][k];
      x.em_code[2 * k][c] = uint8_t(w);
      x.had_code[2 * k][c] = uint8_t(w >> 8);
      x.em_code[2 * k + 1][c] = uint8_t(w >> 16);
      x.had_code[2 * k + 1][c] = uint8_t(w >> 24);
    }
  for (int l = 0; l < 8; ++l)
    for (int k = 0; k < kRows; ++k) x.tracks[10 * l + k] = calc::track_from_word(x.payload[kTrackLane0 + l][k]);
  for (int m = 0; m < 4; ++m)
    for (int j = 0; j < 4; ++j) {
      uint32_t lo = x.payload[kMuonLane0 + m][2 * j], hi = x.payload[kMuonLane0 + m][2 * j + 1];
      calc::Muon& u = x.muons_in[4 * m + j];
      u.valid = (lo >> 31) & 1;
      u.quality = uint8_t((lo >> 27) & 15);
      u.charge = (lo >> 26) & 1;
      u.phi = uint8_t(lo >> 18);
      u.eta = uint8_t((lo >> 11) & 0x7F);
      u.pt = uint16_t(hi & 0x1FF);
    }

  x.cal = calc::calorimeter(x.em_code, x.had_code, b.cal());
  x.egc = calc::egc(x.cal.towers, b.egc());
  x.st = calc::super_towers(x.cal.towers);
  x.jets = calc::jets(x.st, x.cal.occ, b.jet());
  x.taus = calc::taus(x.st, b.tau);
  x.sums = calc::sums(x.cal.towers, x.jets, b.sum());
  x.muons = calc::muons(x.muons_in, x.st, b.muo());

  x.lists.eg = calc::sort_egc(x.egc);
  calc::TrkConfig trk = b.trk();
  x.lists.vtx = calc::vertex(x.tracks, trk);
  x.lists.cat = calc::track_categories(x.lists.eg, x.tracks, x.lists.vtx, trk);
  x.lists.trk_iso = calc::track_isolation(x.lists.eg, x.tracks, x.lists.vtx, trk);
  x.lists.jet = calc::sort_jets(x.jets);
  x.lists.mu = calc::sort_muons(x.muons);
  x.lists.tau = calc::sort_taus(x.taus);
  x.lists.sum_bits = x.sums.bits;

  // score on every crossing, trigger-enable or not
  calc::Forest forest = b.forest();
  x.features = calc::bdt_features(x.lists);
  x.leaves = calc::bdt_leaves(forest, x.features);
  x.lists.score = calc::bdt_score(forest, x.features);

  x.cond = calc::conditions(b.conds(), x.lists);
  x.algo_pre = 0;
  if (x.tag.trig_en)
    for (int a = 0; a < kNumAlgos; ++a)
      if (calc::algorithm(b.algo(a), x.cond)) x.algo_pre |= 1ull << a;
}

void Model::decide(CrossingResult& x, const Pins& p) {
  const Bank& b = banks_[x.tag.bank];
  uint64_t t = cycle_;

  uint64_t passed = 0;
  for (int a = 0; a < kNumAlgos; ++a)
    if ((x.algo_pre >> a) & 1)
      if (calc::prescale(acc_[a], b.algo(a).prescale)) passed |= 1ull << a;
  x.algo_post = passed & b.gdl_mask();

  // rate counters, before the mask and the vetoes
  for (int a = 0; a < kNumAlgos; ++a) {
    rate_pre_[a] += uint32_t((x.algo_pre >> a) & 1);
    rate_post_[a] += uint32_t((passed >> a) & 1);
  }
  rate_log_.push_back(RateStep{x.tag.start + kLatency, x.algo_pre, passed});
  while (rate_log_.size() > kHistory) rate_log_.pop_front();
  x.final_or = x.algo_post != 0;

  held_ = int(accepted_ - done_);
  Decision& d = x.decision;
  d.veto_busy = p.daq_busy;
  d.veto_held = held_ >= kMaxHeld;
  d.veto_rule = false;
  for (int r = 0; r < 4; ++r) {
    uint32_t rule = b.get(0x1A0 + 4 * r);
    uint32_t w = rule & 0x1FF, k = (rule >> 16) & 0xFF;
    if (w == 0) continue;
    uint32_t n = 0;
    for (uint32_t i = 0; i + 1 < w && i < accept_hist_.size(); ++i) n += accept_hist_[i];
    if (n >= k) d.veto_rule = true;
  }
  bool veto = d.veto_busy || d.veto_held || d.veto_rule;

  d.cycle = x.tag.start + kLatency;
  d.crossing = x.tag.index;
  d.xnum = x.tag.xnum;
  d.algo_pre = x.algo_pre;
  d.algo_post = x.algo_post;
  d.final_or = x.final_or;
  d.trig_en = x.tag.trig_en;
  d.accept = x.final_or && !veto;

  accept_hist_.push_front(d.accept ? 1 : 0);
  while (accept_hist_.size() > 512) accept_hist_.pop_back();

  if (x.final_or && veto && x.tag.trig_en) {
    ++dead_cnt_;
    uint32_t dc = dead_cnt_;
    post(t, t + 2, [dc](Visible& v) { v.dead_cnt = dc; });
  }

  if (d.accept) {
    Record rec;
    uint32_t number = event_cnt_++;
    rec.beat[0] = (uint64_t(number) << 32) | (uint64_t(x.tag.orbit & 0xFFFFF) << 12) | x.tag.xnum;
    rec.beat[1] = x.algo_pre;
    rec.beat[2] = x.algo_post;
    uint64_t err_hi = 0, err_lo = 0;
    for (int l = 0; l < 64; ++l)
      if (x.lane_err[l]) err_lo |= 1ull << l;
    for (int l = 64; l < kNumLanes; ++l)
      if (x.lane_err[l]) err_hi |= 1ull << (l - 64);
    rec.beat[3] = (uint64_t(x.sums.bits) << 32) | (uint64_t(x.tag.bank & 1) << 31) | (uint64_t(x.tag.first) << 30) |
                  (uint64_t(x.lists.vtx.found) << 29) | (uint64_t(x.lists.vtx.bin & 31) << 24) | err_hi;
    rec.beat[4] = err_lo;
    auto eg_word = [&](int i) -> uint64_t {
      const calc::EgCand& e = x.lists.eg[i];
      if (!e.valid) return 0;
      return (1u << 31) | (uint32_t(x.lists.cat[i] & 3) << 29) | (uint32_t(e.eta & 31) << 24) |
             (uint32_t(e.phi & 63) << 18) | (uint32_t(x.lists.trk_iso[i]) << 17) | (e.et & 0xFFF);
    };
    auto jet_word = [&](int i) -> uint64_t {
      const calc::Jet& j = x.lists.jet[i];
      if (!j.valid) return 0;
      return (1u << 31) | (uint32_t(j.eta & 15) << 25) | (uint32_t(j.phi & 31) << 20) | (j.et & 0xFFFF);
    };
    auto mu_word = [&](int i) -> uint64_t {
      const calc::Muon& m = x.lists.mu[i];
      if (!m.valid) return 0;
      return (1u << 31) | (uint32_t(m.isolated) << 30) | (uint32_t(m.charge) << 29) | (uint32_t(m.quality & 15) << 25) |
             (uint32_t(m.eta & 0x7F) << 18) | (uint32_t(m.phi) << 10) | (m.pt & 0x1FF);
    };
    for (int i = 0; i < 6; ++i) rec.beat[5 + i] = eg_word(2 * i) | (eg_word(2 * i + 1) << 32);
    for (int i = 0; i < 6; ++i) rec.beat[11 + i] = jet_word(2 * i) | (jet_word(2 * i + 1) << 32);
    for (int i = 0; i < 4; ++i) rec.beat[17 + i] = mu_word(2 * i) | (mu_word(2 * i + 1) << 32);
    auto tau_word = [&](int i) -> uint64_t {
      const calc::Tau& k = x.lists.tau[i];
      if (!k.valid) return 0;
      return (1u << 31) | (uint32_t(k.iso) << 30) | (uint32_t(k.eta & 15) << 25) | (uint32_t(k.phi & 31) << 20) |
             (k.et & 0x3FFF);
    };
    rec.beat[21] = (uint64_t(x.sums.ht) << 32) | x.sums.et;
    rec.beat[22] = (uint64_t(uint32_t(x.sums.ey)) << 32) | uint32_t(x.sums.ex);
    rec.beat[23] = (uint64_t(x.sums.mht2) << 32) | x.sums.met2;
    for (int i = 0; i < 4; ++i) rec.beat[24 + i] = tau_word(2 * i) | (tau_word(2 * i + 1) << 32);
    rec.beat[28] = uint16_t(x.lists.score);
    records.push_back(rec);

    ++accepted_;
    uint32_t ec = event_cnt_;
    post(t, t + 2, [ec](Visible& v) { v.event_cnt = ec; });
    post(t + 2, t + 2, [](Visible& v) { ++v.held; });
  }

  x.decided = true;
  decisions.push_back(d);
  if (on_crossing) on_crossing(x);
}

void Model::swap_clear_now() {
  if (!swap_flipped_ || !swap_pending_ || cycle_ < swap_window_.first || cycle_ > swap_window_.second) return;
  swap_pending_ = false;
  swap_window_.second = cycle_;
  post(cycle_, cycle_, [](Visible& v) { v.swap_pending = false; });
}

void Model::record_done() {
  if (done_ >= accepted_) return;
  ++done_;
  post(cycle_ + 1, cycle_ + 1, [](Visible& v) { --v.held; });
}

// registers

bool Model::global_read(uint32_t a, const Visible& v, uint32_t& value) const {
  auto lanes_word = [&](const std::array<bool, kNumLanes>& bits, int i) {
    uint32_t w = 0;
    for (int b = 0; b < 32 && 32 * i + b < kNumLanes; ++b)
      if (bits[32 * i + b]) w |= 1u << b;
    return w;
  };
  value = 0;
  if (a == 0x00) value = kId;
  else if (a == 0x04) value = 0;
  else if (a == 0x08)
    value = uint32_t(v.active_bank & 1) | (uint32_t(v.swap_pending) << 1) | (uint32_t(v.clearing) << 2) |
            (uint32_t(v.trig_en) << 3) | (uint32_t(v.link_ready) << 4) | (uint32_t(v.held >= kMaxHeld) << 5) |
            (uint32_t(v.held & 15) << 8);
  else if (a == 0x0C) value = v.events;
  else if (a == 0x10) value = v.xing;
  else if (a == 0x14) value = v.orbit;
  else if (a == 0x18) value = v.event_cnt;
  else if (a == 0x1C) value = v.dead_cnt;
  else if (a >= 0x20 && a <= 0x28) value = lanes_word(lane_en_, (a - 0x20) / 4);
  else if (a >= 0x30 && a <= 0x38) value = lanes_word(v.locked, (a - 0x30) / 4);
  else if (a >= 0x40 && a <= 0x48) value = lanes_word(v.sticky, (a - 0x40) / 4);
  else if (a >= 0x50 && a <= 0x58) value = lanes_word(v.masked, (a - 0x50) / 4);
  else if (a >= 0x100 && a < 0x100 + 4 * kNumLanes) {
    int l = (a - 0x100) / 4;
    value = uint32_t(v.skew[l] & 15) | (uint32_t(v.locked[l]) << 4) | (uint32_t(v.masked[l]) << 5) |
            (uint32_t(v.sticky[l]) << 6) | (uint32_t(v.err_count[l]) << 16);
  } else {
    return false;
  }
  return true;
}

// bits of a bank or table read that may come from either bank around a flip or the copy
uint32_t Model::bank_open_mask(uint32_t off, bool shadow, int table, uint32_t word) const {
  if (!swap_flipped_) return 0xFFFFFFFFu;
  auto val = [&](const Bank& b) { return table < 0 ? b.get(off) : table_val(b, table, word); };
  uint32_t a = val(banks_[0]), b = val(banks_[1]);
  uint32_t m = 0xFFFFFFFFu;
  if (cycle_ <= swap_flip_at_ + 1) m &= ~(a ^ b);
  if (shadow && cycle_ >= swap_window_.first && cycle_ <= swap_window_.second + 1) {
    uint32_t old = val(swap_saved_), now = val(banks_[active_bank_]);
    m &= ~(old ^ now);
  }
  return m;
}

uint32_t Model::rate(int word, uint64_t setup) const {
  int a = word / 2;
  bool post_side = word % 2;
  uint32_t v = post_side ? rate_post_[a] : rate_pre_[a];
  for (auto& step : rate_log_)
    if (step.cycle >= setup) v -= uint32_t(((post_side ? step.post : step.pre) >> a) & 1);
  return v;
}

ApbResp Model::apb_read(uint32_t addr, uint64_t setup) {
  ApbResp r;
  uint32_t a = addr & 0xFFFC;
  if (setup == kNever) setup = cycle_ - 1;
  uint64_t now = read_next_cycle ? cycle_ + 1 : cycle_;
  bool pend_open = swap_flipped_ && now >= swap_window_.first && now <= swap_window_.second;
  bool pending = swap_pending_ && !(swap_flipped_ && now > swap_window_.second);

  if (a < 0x1000) {
    uint32_t spy_value = 0, spy_mask = 0;
    if (spy_reg_read(a, setup, spy_value, spy_mask)) {
      r.rdata = spy_value;
      r.mask = spy_mask;
      return r;
    }
    uint32_t ve = 0, vl = 0;
    Visible early = early_, late = late_;
    if (read_next_cycle)
      for (auto& e : events_) {
        if (!e.done_early && e.early <= cycle_ + 1) e.fn(early);
        if (!e.done_late && e.late <= cycle_) e.fn(late);
      }
    if (!global_read(a, early, ve)) {
      r.err = true;
      return r;
    }
    global_read(a, late, vl);
    r.rdata = vl;
    if (a == 0x18 || a == 0x1C || a == 0x14 || a == 0x10) {
      r.mask = prefix_mask(ve, vl);
    } else if (a >= 0x100) {
      r.mask = (~(ve ^ vl) & 0xFFFF) | (prefix_mask(ve >> 16, vl >> 16) << 16);
    } else if (a == 0x08) {
      uint32_t held_mask = prefix_mask((ve >> 8) & 15, (vl >> 8) & 15) << 8;
      r.mask = (~(ve ^ vl) & ~0xF00u & ~0x20u) | (held_mask & 0xF00);
    } else {
      r.mask = ~(ve ^ vl);
    }
    return r;
  }

  if (a < 0x3000) {
    bool shadow = a < 0x2000;
    uint32_t off = a & 0xFFF;
    RegInfo info;
    if (!bank_info(off, info)) {
      r.err = true;
      return r;
    }
    int b = shadow ? active_bank_ ^ 1 : active_bank_;
    r.rdata = banks_[b].get(off);
    r.mask = bank_open_mask(off, shadow, -1, 0);
    return r;
  }

  if (a >= kSpyWindow && a < kSpyWindow + 0x1000) return spy_window(false, a, 0, 0, setup, now);

  // rate counters have no banks, so a pending swap does not block them
  if (a >= kRateBase) {
    if (a >= kRateBase + 4 * kRateWords) {
      r.err = true;
      return r;
    }
    r.rdata = rate(int((a - kRateBase) / 4), setup);
    return r;
  }

  uint32_t word = 0;
  int table = table_of(a, word);
  if (table < 0) {
    r.err = true;
    return r;
  }
  if (pending) {
    r.err = true;
    r.err_open = pend_open;
    return r;
  }
  r.rdata = table_val(banks_[active_bank_ ^ 1], table, word);
  r.err_open = pend_open;
  r.mask = bank_open_mask(0, true, table, word);
  return r;
}

ApbResp Model::apb_write(uint32_t addr, uint32_t wdata, uint8_t strb, uint64_t done) {
  ApbResp r;
  uint32_t a = addr & 0xFFFC;
  uint32_t bm = byte_mask(strb);
  uint64_t c = done == kNever ? cycle_ : done;
  bool pend_open = swap_flipped_ && c >= swap_window_.first && c <= swap_window_.second;
  bool pending = swap_pending_ && !(swap_flipped_ && c > swap_window_.second);

  if (a >= kSpyCtrl && a <= kSpyRow) return spy_reg_write(a, wdata, strb, c);
  if (a < 0x1000) {
    uint32_t dummy;
    if (!global_read(a, early_, dummy)) {
      r.err = true;
      return r;
    }
    uint32_t w = wdata & bm;
    if (a == 0x04) {
      if ((w & 1) && !pending) {
        swap_pending_ = true;
        swap_req_ = true;
        swap_req_cycle_ = c;
        post(c, c, [](Visible& v) { v.swap_pending = true; });
      }
      if (w & 2) ps_clear_at_.push_back(c + 13);
      if (w & 4) {
        cnt_clear_at_.push_back(c + 1);
        err_clear_at_.push_back(c + 2);
      }
    } else if (a == 0x0C) {
      uint32_t clr = w & 7;
      post(c, c, [clr](Visible& v) { v.events &= ~clr; });
    } else if (a >= 0x20 && a <= 0x28) {
      int base = 32 * int((a - 0x20) / 4);
      for (int b = 0; b < 32 && base + b < kNumLanes; ++b)
        if ((bm >> b) & 1) lane_en_[base + b] = (wdata >> b) & 1;
      en_pend_.push_back({c + 2, lane_en_});
    } else if (a >= 0x40 && a <= 0x48) {
      int base = 32 * int((a - 0x40) / 4);
      std::array<bool, kNumLanes> bits{};
      for (int b = 0; b < 32 && base + b < kNumLanes; ++b) bits[base + b] = (w >> b) & 1;
      clr_pend_.push_back({c + 2, bits});
    } else {
      r.err = true;
    }
    return r;
  }

  if (a < 0x3000) {
    uint32_t off = a & 0xFFF;
    RegInfo info;
    if (!bank_info(off, info) || a >= 0x2000) {
      r.err = true;
      return r;
    }
    if (pending) {
      r.err = true;
      r.err_open = pend_open;
      return r;
    }
    r.err_open = pend_open;
    Bank& b = banks_[active_bank_ ^ 1];
    uint32_t old = b.get(off);
    b.set(off, ((old & ~bm) | (wdata & bm)) & info.mask);
    return r;
  }

  if (a >= kSpyWindow && a < kSpyWindow + 0x1000) return spy_window(true, a, wdata, strb, c - 1, c);

  if (a >= kRateBase) {
    r.err = true;
    return r;
  }

  uint32_t word = 0;
  int table = table_of(a, word);
  if (table < 0 || strb != 0xF) {
    r.err = true;
    return r;
  }
  if (pending) {
    r.err = true;
    r.err_open = pend_open;
    return r;
  }
  r.err_open = pend_open;
  table_ref(banks_[active_bank_ ^ 1], table, word) = wdata & table_mask(table, word);
  return r;
}

// spy and playback buffer

void Model::spy_reset() {
  for (auto& row : spy_rows_) row.fill(0);
  for (auto& entry : spy_part_) entry.reset();
  spy_ = SpyStatus{};
  spy_start_ = 0;
  spy_count_ = 12;
  spy_mode_.fill(false);
  spy_row_ = 0;
  spy_arm_at_ = kNever;
  spy_arm_done_ = 0;
  spy_disarm_done_ = kNever;
  spy_orbit_index_ = kNever;
  spy_run_.clear();
  spy_clear_min_ = spy_clear_latest_ = kNever;
  spy_hist_.fill({kNever, SpyStatus{}});
}

void Model::spy_snapshot() { spy_hist_[cycle_ % spy_hist_.size()] = {cycle_, spy_}; }

SpyStatus Model::spy_status_at(uint64_t cycle) const {
  if (cycle >= cycle_) return spy_;
  const auto& h = spy_hist_[cycle % spy_hist_.size()];
  return h.first == cycle ? h.second : spy_;
}

void Model::spy_clear_seen(uint64_t setup, bool clearing) {
  if (clearing)
    spy_clear_min_ = std::max(spy_clear_min_, setup);
  else if (setup > 0)
    spy_clear_latest_ = std::max(spy_clear_min_, std::min(spy_clear_latest_, setup - 1));
}

// every change of state but arming happens here, at the read of word 0
void Model::spy_boundary(CrossingResult& x) {
  uint64_t b = cycle_;
  SpyState& state = spy_.state;
  bool busy = state == SpyState::armed || state == SpyState::running;

  if (spy_disarm_done_ != kNever && b >= spy_disarm_done_ + 2) {
    spy_disarm_done_ = kNever;
    if (busy) {
      state = SpyState::idle;
      return;
    }
  }

  auto take = [&]() {
    state = SpyState::running;
    x.spy_slot = spy_.taken++;
    spy_run_.push_back(x.tag.index);
  };

  if (state == SpyState::running) {
    if (spy_.taken < spy_count_) {
      take();
    } else {
      state = SpyState::done;
      spy_disarm_done_ = kNever;
    }
  } else if (state == SpyState::armed) {
    if (!spy_.orbit) {
      if (x.tag.first && x.tag.start >= spy_arm_done_ + 2) {
        spy_.orbit = true;
        spy_orbit_index_ = x.tag.index;
        if (x.tag.xnum == spy_start_) take();
      }
    } else if (!spy_.missed) {
      if (x.tag.first)
        spy_.missed = true;
      else if (x.tag.xnum == spy_start_)
        take();
    }
  }

  if (x.spy_slot < 0) return;
  for (int l = 0; l < kNumLanes; ++l)
    if (spy_mode_[l]) {
      x.playback[l] = true;
      x.part_used[l] = spy_part_[x.spy_slot][l];
    }
}

void Model::spy_read(CrossingResult& x, int k) {
  if (x.spy_slot < 0) return;
  int row = kRows * x.spy_slot + k;
  for (int l = 0; l < kNumLanes; ++l) {
    if (x.playback[l]) continue;
    spy_rows_[row][l] = x.lane_word[l][k];
    if (k == 0) spy_part_[x.spy_slot][l] = x.taking_part[l];
  }
  if (k == kRows - 1) spy_.taken_late = spy_.taken;
}

bool Model::spy_reg_read(uint32_t a, uint64_t setup, uint32_t& value, uint32_t& mask) const {
  value = 0;
  mask = 0xFFFFFFFFu;
  if (a == kSpyCtrl) {
  } else if (a == kSpyStatus) {
    SpyStatus s = spy_status_at(setup);
    bool clearing = setup <= spy_clear_latest_;
    value = uint32_t(s.state) | (uint32_t(s.orbit) << 2) | (uint32_t(s.missed) << 3) | (uint32_t(clearing) << 4) |
            (uint32_t(s.taken & 15) << 8);
    if (clearing && setup > spy_clear_min_) mask &= ~(1u << 4);
    mask &= ~0xF00u | (prefix_mask(uint32_t(s.taken), uint32_t(s.taken_late)) << 8);
  } else if (a == kSpyStart) {
    value = spy_start_;
  } else if (a == kSpyCount) {
    value = uint32_t(spy_count_);
  } else if (a >= kSpyMode0 && a < kSpyMode0 + 12) {
    int base = 32 * int((a - kSpyMode0) / 4);
    for (int b = 0; b < 32 && base + b < kNumLanes; ++b)
      if (spy_mode_[base + b]) value |= 1u << b;
  } else if (a == kSpyRow) {
    value = uint32_t(spy_row_);
  } else {
    return false;
  }
  return true;
}

ApbResp Model::spy_reg_write(uint32_t a, uint32_t wdata, uint8_t strb, uint64_t done) {
  ApbResp r;
  uint32_t bm = byte_mask(strb);
  uint64_t setup = done - 1;
  SpyState state = spy_status_at(setup).state;
  bool busy = state == SpyState::armed || state == SpyState::running;
  auto merge = [&](uint32_t old, uint32_t keep) { return ((old & ~bm) | (wdata & bm)) & keep; };

  if (a == kSpyCtrl) {
    uint32_t w = wdata & bm;
    bool arm = w & kSpyArm, disarm = w & kSpyDisarm;
    if (arm && disarm) {
      r.err = true;
    } else if (arm) {
      if (busy || setup <= spy_clear_min_) {
        r.err = true;
      } else if (setup <= spy_clear_latest_) {
        // the clear may or may not have ended; the model keeps refusing until told otherwise
        r.err = true;
        r.err_open = true;
      } else {
        spy_arm_at_ = done + 1;
        spy_arm_done_ = done;
      }
    } else if (disarm && busy) {
      spy_disarm_done_ = std::min(spy_disarm_done_, done);
    }
    return r;
  }
  if (a == kSpyStatus || busy) {
    r.err = true;
    return r;
  }
  if (a == kSpyStart) {
    spy_start_ = uint16_t(merge(spy_start_, 0xFFF));
  } else if (a == kSpyCount) {
    uint32_t count = merge(uint32_t(spy_count_), 0xF);
    if (count < 1 || count > uint32_t(kSpyEntries))
      r.err = true;
    else
      spy_count_ = int(count);
  } else if (a == kSpyRow) {
    spy_row_ = int(merge(uint32_t(spy_row_), 0x7F));
  } else if (a >= kSpyMode0 && a < kSpyMode0 + 12) {
    int base = 32 * int((a - kSpyMode0) / 4);
    uint32_t old = 0;
    for (int b = 0; b < 32 && base + b < kNumLanes; ++b)
      if (spy_mode_[base + b]) old |= 1u << b;
    uint32_t now = merge(old, 0xFFFFFFFFu);
    for (int b = 0; b < 32 && base + b < kNumLanes; ++b) spy_mode_[base + b] = (now >> b) & 1;
  } else {
    r.err = true;
  }
  return r;
}

ApbResp Model::spy_window(bool write, uint32_t a, uint32_t wdata, uint8_t strb, uint64_t setup, uint64_t done) {
  ApbResp r;
  uint32_t off = a - kSpyWindow;
  bool word = off < 8u * kNumLanes;
  uint32_t part_off = a - kSpyPartBase;
  bool part = a >= kSpyPartBase && part_off < 16u * kSpyEntries;
  SpyState state = spy_status_at(setup).state;
  if ((!word && !part) || state == SpyState::armed || state == SpyState::running || (write && strb != 0xF)) {
    r.err = true;
    return r;
  }

  // a window access completes only once the clear is done
  spy_clear_seen(done, false);

  if (word) {
    uint64_t& cell = spy_rows_[spy_row_][off / 8];
    bool side = off % 8 == 4;
    if (!write)
      r.rdata = side ? uint32_t(cell >> 32) & 7 : uint32_t(cell);
    else if (side)
      cell = (cell & 0xFFFFFFFFull) | (uint64_t(wdata & 7) << 32);
    else
      cell = (cell & ~0xFFFFFFFFull) | wdata;
    return r;
  }

  int entry = int(part_off / 16), j = int(part_off % 16) / 4;
  for (int b = 0; b < 32 && j < 3 && 32 * j + b < kNumLanes; ++b) {
    if (!write && spy_part_[entry][32 * j + b]) r.rdata |= 1u << b;
    if (write) spy_part_[entry][32 * j + b] = (wdata >> b) & 1;
  }
  return r;
}

}  // namespace eul
