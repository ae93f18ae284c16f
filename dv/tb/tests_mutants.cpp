#include <iterator>
#include <map>
#include <string>

#include "env.h"
#include "eul_regs.h"

namespace tb {

// trk_window_edges: one photon and one track per crossing, the track on the
// last position inside the matching window or the first outside it
void test_trk_window_edges(Env& env) {
  Gen& g = env.gen;
  const unsigned deta = g.uniform(1, 8);
  const unsigned dphi = g.uniform(1, 12);
  const unsigned qmin = g.uniform(1, 3);
  struct Placed {
    int ring = 0, col = 0;
    bool inside = false;
  };
  std::map<uint64_t, Placed> placed;

  env.generator = [&](Event& ev, uint64_t n) {
    Placed p;
    p.ring = static_cast<int>(g.uniform(3, 16));
    // every third cluster sits next to the phi seam, so the window wraps
    static const int seam[4] = {0, 1, 62, 63};
    p.col = n % 3 == 0 ? seam[g.uniform(0, 3)] : static_cast<int>(g.uniform(0, kColumns - 1));
    g.shower(ev, p.ring, p.col, g.uniform(40, 120), false);

    int eta = 4 * p.ring + 2, phi = 4 * p.col + 2;
    unsigned quality = 3;
    p.inside = g.chance(0.5);
    int reach = p.inside ? 0 : 1;
    int side = g.chance(0.5) ? 1 : -1;
    switch (g.uniform(0, 2)) {
      case 0:
        eta += side * (static_cast<int>(deta) + reach);
        break;
      case 1:
        phi += side * (static_cast<int>(dphi) + reach);
        break;
      default:
        quality = qmin - reach;
        break;
    }
    Track& t = ev.tracks[g.uniform(0, kTracks - 1)];
    t.valid = true;
    t.quality = quality;
    t.charge = g.uniform(0, 1);
    t.eta = static_cast<unsigned>(eta);
    t.phi = static_cast<unsigned>((phi + 256) % 256);
    t.z0 = g.random_z0();
    t.pt_code = encode(g.uniform(1, 200));
    placed[n] = p;
  };

  // the category follows from where the track was put, whatever its pT
  int checked = 0, inside = 0;
  env.on_crossing = [&](const eul::CrossingResult& x, const Event* ev) {
    auto it = placed.find(env.grid_index(x.tag.start));
    if (!ev || it == placed.end()) return;
    const Placed& p = it->second;
    if (!x.taking_part[p.col] || !x.taking_part[(p.col + 1) % kColumns]) return;
    for (int l = kFirstTrackLane; l < kFirstMuonLane; ++l)
      if (!x.taking_part[l]) return;
    int found = -1;
    for (int i = 0; i < eul::kSortedEg; ++i)
      if (x.lists.eg[i].valid && x.lists.eg[i].eta == p.ring && x.lists.eg[i].phi == p.col) found = i;
    env.expect(found >= 0, x.tag.index, "placed cluster in the sorted list", 1, 0);
    if (found < 0) return;
    env.expect((x.lists.cat[found] != 0) == p.inside, x.tag.index,
               "category of a cluster with its track " + std::string(p.inside ? "inside" : "outside"),
               p.inside, x.lists.cat[found]);
    ++checked;
    if (p.inside) ++inside;
    placed.erase(placed.begin(), std::next(it));
  };

  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), 10);
    env.write_ok(EUL_SHADOW(EUL_BANK_TRK_WINDOW), deta | (dphi << 8) | (qmin << 16));
  });
  env.run_crossings(300);
  env.finish();
  env.expect(checked >= 150, 0, "crossings checked", 150, checked);
  env.expect(inside >= 50 && checked - inside >= 50, 0, "crossings with the track inside", 50, inside);
}

namespace {

uint32_t read_reg(Env& env, uint32_t addr, const std::string& what) {
  ApbResult r = env.read(addr);
  env.expect(!r.err, 0, what + " pslverr_o", 0, 1);
  return r.rdata;
}

}  // namespace

// csr_lane_words: lock, error and mask words of every lane word, one faulted
// lane at a time, against the lane that the test faulted
void test_csr_lane_words(Env& env) {
  env.start([&] { env.menu_accept_all(); });
  const uint32_t all[3] = {0xFFFFFFFFu, 0xFFFFFFFFu, EUL_LANE_EN2_MASK};
  for (int w = 0; w < 3; ++w) {
    uint32_t lock = read_reg(env, EUL_REG_LANE_LOCK(w), "LANE_LOCK");
    env.expect(lock == all[w], 0, "LANE_LOCK" + std::to_string(w), all[w], lock);
  }

  for (int round = 0; round < 6; ++round) {
    int word = round % 3;
    int lane = 32 * word + static_cast<int>(env.gen.uniform(0, word == 2 ? 11 : 31));
    FrameFault fault;
    fault.crc = true;
    env.faults[{env.grid_index(env.next_grid(env.now() + 30)), lane}] = fault;
    env.note("crc fault on lane " + std::to_string(lane));
    env.run_crossings(8);
    for (int w = 0; w < 3; ++w) {
      uint32_t want = w == word ? EUL_LANE_BIT(lane) : 0;
      uint32_t err = read_reg(env, EUL_REG_LANE_ERR(w), "LANE_ERR");
      uint32_t mask = read_reg(env, EUL_REG_LANE_MASK(w), "LANE_MASK");
      uint32_t lock = read_reg(env, EUL_REG_LANE_LOCK(w), "LANE_LOCK");
      env.expect(err == want, 0, "LANE_ERR" + std::to_string(w) + " after a fault on lane " + std::to_string(lane),
                 want, err);
      env.expect(mask == want, 0, "LANE_MASK" + std::to_string(w) + " after a fault on lane " + std::to_string(lane),
                 want, mask);
      env.expect(lock == all[w], 0, "LANE_LOCK" + std::to_string(w) + " after a fault", all[w], lock);
    }
    env.write_ok(EUL_REG_LANE_ERR(word), EUL_LANE_BIT(lane));
    env.run_crossings(4);
    for (int w = 0; w < 3; ++w) {
      uint32_t mask = read_reg(env, EUL_REG_LANE_MASK(w), "LANE_MASK");
      env.expect(mask == 0, 0, "LANE_MASK" + std::to_string(w) + " after the clear", 0, mask);
    }
  }
  env.finish();
}

// rule_swap: rule 0 changes its window and count at every swap while every
// crossing wants an accept, so the first crossing of each bank must use the
// rule of its own bank
void test_rule_swap(Env& env) {
  const uint32_t tight = (1u << 16) | 3u;    // at most 1 accept in any 3 crossings
  const uint32_t loose = (8u << 16) | 25u;   // at most 8 in any 25
  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(0)), tight);
  });
  env.run_crossings(40);
  for (int swap = 0; swap < 12; ++swap) {
    env.write_ok(EUL_SHADOW(EUL_BANK_TCS_RULE(0)), swap % 2 ? tight : loose);
    env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
    env.marker_next(static_cast<int>(env.gen.uniform(0, 9)), 1);
    env.run_crossings(40);
    uint32_t status = read_reg(env, EUL_REG_STATUS, "STATUS");
    env.expect(!(status & EUL_STATUS_SWAP_PENDING), 0, "swap pending after the marker", 0, status);
  }
  env.finish();
  env.expect(env.vetoes_rule >= 100, 0, "accepts vetoed by a rule", 100, env.vetoes_rule);
}

}  // namespace tb
