#include <array>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"

namespace tb {

// trk_window_edges: one photon and one track per crossing, the track on the
// last position inside the matching window or the first outside it; with
// association on, a harder track far from the photon sets the vertex and the
// z distance is one more bound of the window
void test_trk_window_edges(Env& env) {
  Gen& g = env.gen;
  const unsigned deta = g.uniform(1, 8);
  const unsigned dphi = g.uniform(1, 12);
  const unsigned qmin = g.uniform(1, 3);
  // vtx_pt_max above 0, so that the anchor always makes a vertex
  const unsigned vtx_pt_max = g.chance(0.5) ? g.uniform(1, 100) : g.uniform(101, 1023);
  const unsigned vtx_qmin = g.uniform(0, 3);
  const unsigned vtx_dz = g.uniform(0, 8);
  // association for matching on odd seeds, so that the list runs both
  const bool assoc_match = env.opt.seed % 2 == 1, assoc_iso = g.chance(0.5);
  const uint32_t vtx_reg = ((vtx_pt_max << EUL_TRK_VTX_PT_MAX_SHIFT) & EUL_TRK_VTX_PT_MAX_MASK) |
                           ((vtx_qmin << EUL_TRK_VTX_QMIN_SHIFT) & EUL_TRK_VTX_QMIN_MASK) |
                           ((vtx_dz << EUL_TRK_VTX_DZ_SHIFT) & EUL_TRK_VTX_DZ_MASK) |
                           (assoc_match ? EUL_TRK_VTX_ASSOC_MATCH : 0u) | (assoc_iso ? EUL_TRK_VTX_ASSOC_ISO : 0u);
  const uint32_t iso_reg = ((g.uniform(0, 16) << EUL_TRK_ISO_DETA_SHIFT) & EUL_TRK_ISO_DETA_MASK) |
                           ((g.uniform(0, 16) << EUL_TRK_ISO_DPHI_SHIFT) & EUL_TRK_ISO_DPHI_MASK) |
                           ((g.uniform(0, 3) << EUL_TRK_ISO_QMIN_SHIFT) & EUL_TRK_ISO_QMIN_MASK) |
                           ((g.uniform(0, 255) << EUL_TRK_ISO_FRAC_SHIFT) & EUL_TRK_ISO_FRAC_MASK);
  std::printf("deta %u, dphi %u, qmin %u, TRK_VTX 0x%08x, TRK_ISO 0x%08x\n", deta, dphi, qmin, vtx_reg, iso_reg);
  struct Placed {
    int ring = 0, col = 0;
    bool inside = false;
    int bound = 0;
  };
  std::map<uint64_t, Placed> placed;
  const char* bound_name[4] = {"eta", "phi", "quality", "z"};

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
    p.bound = static_cast<int>(g.uniform(0, assoc_match ? 3 : 2));
    switch (p.bound) {
      case 0:
        eta += side * (static_cast<int>(deta) + reach);
        break;
      case 1:
        phi += side * (static_cast<int>(dphi) + reach);
        break;
      case 2:
        quality = qmin - reach;
        break;
      default:
        break;
    }
    int slot = static_cast<int>(g.uniform(0, kTracks - 1));
    Track& t = ev.tracks[slot];
    t.valid = true;
    t.quality = quality;
    t.charge = g.uniform(0, 1);
    t.eta = static_cast<unsigned>(eta);
    t.phi = static_cast<unsigned>((phi + 256) % 256);
    t.z0 = g.random_z0();
    t.pt_code = encode(g.uniform(1, 200));

    if (assoc_match) {
      // the anchor sits 40 quarter rings from the photon, outside every matching window
      Track& a = ev.tracks[(slot + 1 + g.uniform(0, kTracks - 2)) % kTracks];
      a.valid = true;
      a.quality = 3;
      a.eta = static_cast<unsigned>((4 * p.ring + 2 + 40) % 80);
      a.phi = g.uniform(0, 255);
      a.z0 = static_cast<int>(g.uniform(0, 27)) - 14;
      a.pt_code = encode(g.uniform(100, 400));
      // the probe's z0 is picked from where the vertex then falls
      TrackSettings cfg;
      cfg.vtx_pt_max = vtx_pt_max, cfg.vtx_qmin = vtx_qmin, cfg.vtx_dz = vtx_dz;
      std::vector<int> fits;
      for (int z0 = -16; z0 <= 15; ++z0) {
        t.z0 = z0;
        ZVertex v = find_vertex(ev.tracks, cfg);
        int dz = std::abs(static_cast<int>(t.bin()) - static_cast<int>(v.bin));
        bool ok = p.bound == 3 ? v.found && dz == static_cast<int>(vtx_dz) + reach : is_associated(t, v, cfg);
        if (ok) fits.push_back(z0);
      }
      if (fits.empty()) return;
      t.z0 = fits[g.uniform(0, static_cast<unsigned>(fits.size() - 1))];
    }
    placed[n] = p;
  };

  // the category follows from where the track was put, whatever its pT, and the harness reference agrees
  int checked = 0, inside = 0;
  std::array<int, 4> bounds{};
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
    std::string where = std::string(p.inside ? "inside" : "outside") + " the " + bound_name[p.bound] + " bound";
    env.expect((x.lists.cat[found] != 0) == p.inside, x.tag.index, "category of a cluster with its track " + where,
               p.inside, x.lists.cat[found]);
    const Xing* xing = env.xing_by_index(x.tag.index);
    if (xing && xing->cfg) {
      const Tracks tracks = tracks_seen(*ev, x.taking_part);
      const TrackSettings cfg = xing->cfg->trk();
      const auto& e = x.lists.eg[found];
      EgTrackMatch m = match_tracks(true, e.eta, e.phi, e.et, tracks, find_vertex(tracks, cfg), cfg);
      env.expect((m.cat != 0) == p.inside, x.tag.index, "harness category of a track " + where, p.inside, m.cat);
      env.expect(x.lists.cat[found] == m.cat, x.tag.index, "category against the harness", m.cat,
                 x.lists.cat[found]);
      env.expect(x.lists.trk_iso[found] == m.trk_iso, x.tag.index, "track isolation against the harness", m.trk_iso,
                 x.lists.trk_iso[found]);
    }
    ++checked;
    ++bounds[p.bound];
    if (p.inside) ++inside;
    placed.erase(placed.begin(), std::next(it));
  };

  env.start([&] {
    env.menu_accept_all();
    env.write_ok(EUL_SHADOW(EUL_BANK_EGC_SEED_THR), 10);
    env.write_ok(EUL_SHADOW(EUL_BANK_TRK_WINDOW), (deta << EUL_TRK_WINDOW_DETA_SHIFT) |
                                                      (dphi << EUL_TRK_WINDOW_DPHI_SHIFT) |
                                                      (qmin << EUL_TRK_WINDOW_QMIN_SHIFT));
    env.write_ok(EUL_SHADOW(EUL_BANK_TRK_VTX), vtx_reg);
    env.write_ok(EUL_SHADOW(EUL_BANK_TRK_ISO), iso_reg);
  });
  env.run_crossings(300);
  env.finish();
  env.expect(checked >= 150, 0, "crossings checked", 150, checked);
  env.expect(inside >= 50 && checked - inside >= 50, 0, "crossings with the track inside", 50, inside);
  for (int b = 0; b < (assoc_match ? 4 : 3); ++b)
    env.expect(bounds[b] >= 20, 0, std::string("crossings at the ") + bound_name[b] + " bound", 20, bounds[b]);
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
