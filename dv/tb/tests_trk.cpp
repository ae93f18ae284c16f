#include "tests_trk.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "eul_regs.h"
#include "stim.h"

namespace tb {

void write_trk(Env& env, const TrackSettings& cfg) {
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_WINDOW), cfg.window_word());
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_RATIO), cfg.ratio_word());
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_VTX), cfg.vtx_word());
  env.write_ok(EUL_SHADOW(EUL_BANK_TRK_ISO), cfg.iso_word());
}

namespace {

constexpr unsigned kPtTop = 952;

bool exact(unsigned pt) { return pt <= kPtTop && decode(encode(pt)) == pt; }

// largest coded pT up to cap
unsigned exact_below(unsigned cap) {
  unsigned best = 0;
  for (unsigned code = 0; code < 256; ++code)
    if (decode(code) <= cap) best = std::max(best, decode(code));
  return best;
}

unsigned exact_above(unsigned pt) { return decode(encode(pt)); }

int pick(Gen& g, int lo, int hi) { return lo + static_cast<int>(g.uniform(0, static_cast<unsigned>(hi - lo))); }
int either_side(Gen& g, int lo, int hi) { return g.chance(0.5) ? pick(g, lo, hi) : -pick(g, lo, hi); }

// two coded EM towers, seed first
bool split_cluster(unsigned et, unsigned& seed, unsigned& side) {
  for (unsigned s = std::min(et, kPtTop); 2 * s >= et; --s)
    if (exact(s) && exact(et - s)) {
      seed = s;
      side = et - s;
      return true;
    }
  return false;
}

unsigned buildable(unsigned et) {
  unsigned s = 0, n = 0;
  while (!split_cluster(et, s, n)) ++et;
  return et;
}

void put_cluster(Event& ev, int ring, int col, unsigned et) {
  unsigned s = 0, n = 0;
  split_cluster(et, s, n);
  ev.em[ring][(col + kColumns) % kColumns] = static_cast<uint8_t>(encode(s));
  ev.em[ring][(col + 1) % kColumns] = static_cast<uint8_t>(encode(n));
}

Track make_track(int eta, int phi, int bin, unsigned quality, unsigned pt) {
  Track t;
  t.valid = true;
  t.quality = quality;
  t.eta = static_cast<unsigned>(eta);
  t.phi = static_cast<unsigned>((phi % 256 + 256) % 256);
  t.z0 = bin - 16;
  t.pt_code = encode(pt);
  return t;
}

Track track_near(int ring, int col, int de, int dp, int bin, unsigned quality, unsigned pt) {
  return make_track(4 * ring + 2 + de, 4 * col + 2 + dp, bin, quality, pt);
}

int place(Gen& g, Event& ev, const Track& t) {
  int slot = g.free_track_slot(ev);
  if (slot >= 0) ev.tracks[slot] = t;
  return slot;
}

// coded parts of an exact total
std::vector<unsigned> split_exact(Gen& g, unsigned total, unsigned cap) {
  std::vector<unsigned> parts;
  while (total) {
    unsigned want = std::min(total, cap);
    if (want > 64 && g.chance(0.5)) want = g.uniform(want / 2, want);
    unsigned part = exact_below(want);
    parts.push_back(part);
    total -= part;
  }
  return parts;
}

// fewest coded parts
std::vector<unsigned> greedy_exact(unsigned total, unsigned cap) {
  std::vector<unsigned> parts;
  while (total) {
    parts.push_back(exact_below(std::min(total, cap)));
    total -= parts.back();
  }
  return parts;
}

void random_tracks(Gen& g, Event& ev, int count) {
  for (int i = 0; i < count; ++i) {
    Track t = make_track(pick(g, 0, 79), pick(g, 0, 255), pick(g, 0, 31), g.uniform(0, 3), 0);
    t.charge = g.uniform(0, 1);
    t.pt_code = g.chance(0.7) ? g.uniform(0, 80) : g.uniform(0, 255);
    if (place(g, ev, t) < 0) return;
  }
}

void tracks_around(Gen& g, Event& ev, int ring, int col, int count, int reach) {
  for (int i = 0; i < count; ++i) {
    Track t = track_near(ring, col, pick(g, -reach, reach), pick(g, -reach, reach), pick(g, 0, 31), g.uniform(0, 3), 0);
    t.pt_code = g.chance(0.6) ? g.uniform(8, 120) : g.uniform(0, 255);
    if (place(g, ev, t) < 0) return;
  }
}

// cluster positions 16 columns apart
std::vector<std::pair<int, int>> positions(Gen& g, int count) {
  static const int seam[4] = {62, 63, 0, 1};
  int first = g.chance(0.25) ? seam[g.uniform(0, 3)] : pick(g, 0, kColumns - 1);
  std::vector<std::pair<int, int>> at;
  for (int i = 0; i < count; ++i) at.push_back({pick(g, 4, 15), (first + 16 * i) % kColumns});
  return at;
}

// three-bin vertex group
void vertex_group(Gen& g, Event& ev, int bin, unsigned quality_lo, unsigned side_pt, unsigned centre_pt, int eta) {
  for (int d = -1; d <= 1; ++d) {
    Track t = make_track(eta < 0 ? pick(g, 0, 79) : eta, pick(g, 0, 255), bin + d, g.uniform(quality_lo, 3),
                         d ? side_pt : centre_pt);
    place(g, ev, t);
  }
}

uint32_t record_half(const RecordBeats& r, int first_beat, int entry) {
  uint64_t beat = r[first_beat + entry / 2];
  return static_cast<uint32_t>(entry % 2 ? beat >> 32 : beat);
}

std::string at_cluster(int ring, int col) {
  return " at ring " + std::to_string(ring) + " column " + std::to_string(col);
}

// record entry with computed cat and iso
struct EgEntry {
  bool valid = false;
  int ring = 0, col = 0;
  unsigned et = 0, cat = 0;
  bool iso = false;
};

// placed cluster, cat and iso by [assoc_match][assoc_iso]
struct Placed {
  int ring = 0, col = 0;
  unsigned et = 0;
  std::string what;
  int cat[2][2] = {{-1, -1}, {-1, -1}};
  int iso[2][2] = {{-1, -1}, {-1, -1}};

  void all_cat(int c) { cat[0][0] = cat[0][1] = cat[1][0] = cat[1][1] = c; }
  void all_iso(int i) { iso[0][0] = iso[0][1] = iso[1][0] = iso[1][1] = i; }
};

constexpr int kAnyVertex = -2, kNoVertex = -1;

struct Plan {
  int kind = -1;
  std::vector<Placed> clusters;
  int vertex = kAnyVertex;   // bin by construction
};

// the tag muon alone fires the menu, so only tagged crossings are recorded and none is vetoed
class TrkBench {
 public:
  TrkBench(Env& env, std::vector<std::string> names) : env_(env), names_(std::move(names)), recorded_(names_.size()) {}

  std::vector<std::pair<uint64_t, TrackSettings>> timeline;   // first crossing by grid index, settings from it on
  std::map<uint64_t, Plan> plans;
  std::function<void(const RecordBeats&, uint64_t, const std::vector<EgEntry>&)> on_entries;

  const TrackSettings& cfg_at(uint64_t n) const {
    const TrackSettings* c = &timeline.front().second;
    for (auto& t : timeline)
      if (n >= t.first) c = &t.second;
    return *c;
  }

  void tag(Event& ev) { env_.gen.muon(ev, 0, 40, 100, 200, 15); }

  void menu() {
    env_.write_cond(0, cond_count(muon, 1, 0, 127, 0, 1));
    env_.write_algo(0, {0, 0, 0, 0}, 127, kFirstOnly, 256);
    env_.write_mask(1);
  }

  void hook() {
    env_.on_crossing = [this](const eul::CrossingResult& x, const Event* ev) {
      uint64_t n = env_.grid_index(x.tag.start);
      unsigned lanes = 0;
      for (int l = 0; l < 8; ++l)
        if (x.taking_part[kFirstTrackLane + l]) lanes |= 1u << l;
      track_lanes_[n] = lanes;
      if (!ev || !x.tag.trig_en) return;
      if (lanes != 0xFFu) ++lanes_off_;
      if (plans.count(n)) live_[n] = x.tag.start;
    };
    env_.on_record = [this](const RecordBeats& r, uint64_t n) { check(r, n); };
  }

  // Env::finish raises busy, so crossings decided after this point have no record
  void finish() {
    closing_ = env_.now();
    env_.finish();
  }

  // counts and missing records
  void summary(int min_per_kind) {
    for (size_t k = 0; k < names_.size(); ++k) {
      std::printf("%s: %d records\n", names_[k].c_str(), recorded_[k]);
      env_.expect(recorded_[k] >= min_per_kind, 0, "records of " + names_[k], min_per_kind, recorded_[k]);
    }
    std::printf("%d e/gamma entries checked, %d track-isolated, %d by category 0/1/2: %d/%d/%d\n", entries_,
                isolated_, entries_, cats_[0], cats_[1], cats_[2]);
    size_t due = 0;
    for (auto [n, start] : live_) {
      if (start + kLatency - 1 >= closing_) continue;
      ++due;
      if (!seen_.count(n)) env_.error(n, "tagged crossing with trigger-enable and no record", 1, 0);
    }
    env_.expect(lanes_off_ == 0, 0, "crossings with a track lane taking no part", 0, lanes_off_);
    env_.expect(due >= 20, 0, "tagged crossings with trigger-enable", 20, due);
  }

 private:
  void check(const RecordBeats& r, uint64_t n) {
    const Event* ev = env_.event(n);
    auto lanes = track_lanes_.find(n);
    if (!ev || lanes == track_lanes_.end()) {
      env_.error(n, "event and lane state of a recorded crossing", 1, 0);
      return;
    }
    Tracks tracks = ev->tracks;
    for (int i = 0; i < kTracks; ++i)
      if (!((lanes->second >> (i / 10)) & 1u)) tracks[i].valid = false;
    const TrackSettings& cfg = cfg_at(n);
    ZVertex v = find_vertex(tracks, cfg);
    bool found = (r[3] >> 29) & 1u;
    unsigned bin = (r[3] >> 24) & 31u;
    env_.expect(found == v.found, n, "record vertex found", v.found, found);
    env_.expect(bin == v.bin, n, "record vertex bin", v.bin, bin);

    std::vector<EgEntry> list(eul::kSortedEg);
    for (int i = 0; i < eul::kSortedEg; ++i) {
      uint32_t w = record_half(r, 5, i);
      EgEntry& e = list[i];
      e.valid = w >> 31;
      if (!e.valid) continue;
      e.ring = static_cast<int>((w >> 24) & 31u);
      e.col = static_cast<int>((w >> 18) & 63u);
      e.et = w & 0xFFFu;
      EgTrackMatch m = match_tracks(true, e.ring, e.col, e.et, tracks, v, cfg);
      e.cat = m.cat;
      e.iso = m.trk_iso;
      std::string where = " of e/gamma " + std::to_string(i) + at_cluster(e.ring, e.col);
      env_.expect(((w >> 29) & 3u) == m.cat, n, "record category" + where, m.cat, (w >> 29) & 3u);
      env_.expect(((w >> 17) & 1u) == m.trk_iso, n, "record track isolation" + where, m.trk_iso, (w >> 17) & 1u);
      ++entries_;
      ++cats_[m.cat];
      isolated_ += m.trk_iso;
    }

    auto it = plans.find(n);
    if (it != plans.end()) {
      const Plan& p = it->second;
      seen_.insert(n);
      ++recorded_[p.kind];
      const std::string kind = " (" + names_[p.kind] + ")";
      if (p.vertex == kNoVertex)
        env_.expect(!v.found, n, "vertex of the construction" + kind, 0, v.found);
      else if (p.vertex >= 0)
        env_.expect(v.found && v.bin == static_cast<unsigned>(p.vertex), n, "vertex of the construction" + kind,
                    p.vertex, v.found ? v.bin : 99);
      for (const Placed& c : p.clusters) {
        std::string where = at_cluster(c.ring, c.col) + " (" + c.what + ")";
        auto e = std::find_if(list.begin(), list.end(),
                              [&](const EgEntry& x) { return x.valid && x.ring == c.ring && x.col == c.col; });
        if (e == list.end()) {
          env_.error(n, "placed cluster in the record" + where, 1, 0);
          continue;
        }
        env_.expect(e->et == c.et, n, "ET of the placed cluster" + where, c.et, e->et);
        int want_cat = c.cat[cfg.assoc_match][cfg.assoc_iso], want_iso = c.iso[cfg.assoc_match][cfg.assoc_iso];
        if (want_cat >= 0)
          env_.expect(e->cat == static_cast<unsigned>(want_cat), n, "category of the construction" + where, want_cat,
                      e->cat);
        if (want_iso >= 0)
          env_.expect(e->iso == (want_iso == 1), n, "track isolation of the construction" + where, want_iso, e->iso);
      }
    }
    if (on_entries) on_entries(r, n, list);
  }

  Env& env_;
  std::vector<std::string> names_;
  std::vector<int> recorded_;
  std::map<uint64_t, unsigned> track_lanes_;
  std::map<uint64_t, uint64_t> live_;   // tagged crossings with trigger-enable, by start edge
  std::set<uint64_t> seen_;
  uint64_t closing_ = ~0ull;
  int lanes_off_ = 0, entries_ = 0, isolated_ = 0;
  int cats_[4] = {};
};

// swap at a marker of random phase
uint64_t swap_in(Env& env, TrkBench& bench, const TrackSettings& cfg) {
  write_trk(env, cfg);
  env.write_ok(EUL_REG_CTRL, EUL_CTRL_SWAP);
  uint64_t marker = env.next_grid(env.now() + 20, static_cast<int>(env.gen.uniform(0, 9)));
  env.orbit_pulse(marker, 1);
  uint64_t n = env.grid_index(env.next_grid(marker, 0));
  bench.timeline.push_back({n, cfg});
  return n;
}

void expect_active(Env& env, const TrackSettings& cfg, const std::string& when) {
  const std::pair<uint32_t, uint32_t> regs[] = {{EUL_BANK_TRK_WINDOW, cfg.window_word()},
                                                {EUL_BANK_TRK_VTX, cfg.vtx_word()},
                                                {EUL_BANK_TRK_ISO, cfg.iso_word()}};
  for (auto [off, want] : regs) {
    ApbResult r = env.read(EUL_ACTIVE(off));
    env.expect(!r.err && r.rdata == want, 0, "active track register " + std::to_string(off) + " " + when, want,
               r.rdata);
  }
}

}  // namespace

// trk_vertex
void test_trk_vertex(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  TrackSettings cfg;
  cfg.vtx_pt_max = g.uniform(150, 400);
  cfg.vtx_qmin = g.uniform(1, 3);
  enum Kind { at_2, at_28, at_0, bin_31, tie, above, saturation, quality, none, lone, noise, kinds };
  TrkBench bench(env, {"vertex at bin 2", "vertex at bin 28", "vertex at bin 0", "tracks in bin 31, or in bins 31 and 0",
                       "two equal largest windows", "second window larger by one", "vtx_pt_max saturation",
                       "vtx_qmin at the cut", "no vertex", "vertex among uncounted tracks", "random tracks"});
  bench.timeline.push_back({0, cfg});
  // bursts of four tagged crossings
  const int bursts[4][4] = {{at_2, at_28, at_2, at_28},
                            {lone, none, lone, bin_31},
                            {at_0, tie, above, saturation},
                            {quality, none, noise, at_0}};
  const unsigned q = cfg.vtx_qmin;
  auto counted = [&]() { return g.uniform(q, 3); };
  auto add = [&](Event& ev, int bin, unsigned pt, unsigned quality) {
    place(g, ev, make_track(pick(g, 0, 79), pick(g, 0, 255), bin, quality, pt));
  };
  auto clusters = [&](Event& ev, int count) {
    for (auto [ring, col] : positions(g, count)) {
      put_cluster(ev, ring, col, buildable(g.uniform(20, 300)));
      tracks_around(g, ev, ring, col, static_cast<int>(g.uniform(0, 4)), 10);
    }
  };

  env.generator = [&](Event& ev, uint64_t n) {
    if (n % 16 >= 4) {
      random_tracks(g, ev, static_cast<int>(g.uniform(0, 80)));
      clusters(ev, static_cast<int>(g.uniform(0, 2)));
      return;
    }
    bench.tag(ev);
    Plan p;
    p.kind = bursts[(n / 16) % 4][n % 16];
    switch (p.kind) {
      case at_2:
      case at_28: {
        int c = p.kind == at_2 ? 2 : 28;
        add(ev, c - 1, g.uniform(1, 60), counted());
        add(ev, c, g.uniform(61, 300), counted());
        add(ev, c + 1, g.uniform(1, 60), counted());
        p.vertex = c;
        break;
      }
      case at_0:
        for (int i = static_cast<int>(g.uniform(1, 3)); i > 0; --i) add(ev, 0, g.uniform(1, 500), counted());
        if (g.chance(0.5)) add(ev, 1, g.uniform(1, 500), counted());
        p.vertex = 0;
        break;
      case bin_31: {
        unsigned top_sum = 0;
        for (int i = static_cast<int>(g.uniform(1, 4)); i > 0; --i) {
          unsigned pt = exact_above(g.uniform(2, 900));
          add(ev, 31, pt, counted());
          top_sum += std::min(pt, cfg.vtx_pt_max);
        }
        // a smaller bin 0 leaves v at 30, and wins only if the window of bin 31 wraps to bin 0
        if (g.chance(0.5)) add(ev, 0, exact_below(g.uniform(1, top_sum - 1)), counted());
        p.vertex = 30;
        break;
      }
      case tie:
      case above: {
        // equal sums at two centres
        int b = pick(g, 1, 25), c = pick(g, b + 5, 30);
        unsigned pt[3] = {g.uniform(1, 60), g.uniform(1, 60), g.uniform(1, 60)};
        for (int d = 0; d < 3; ++d) add(ev, b - 1 + d, pt[d], counted());
        std::swap(pt[0], pt[g.uniform(0, 2)]);
        if (p.kind == above) pt[g.uniform(0, 2)] += 1;
        for (int d = 0; d < 3; ++d) add(ev, c - 1 + d, pt[d], counted());
        p.vertex = p.kind == tie ? b : c;
        break;
      }
      case saturation: {
        // clamp decides the winner
        int a = pick(g, 1, 30), b = 0;
        do b = pick(g, 1, 30);
        while (std::abs(a - b) < 3);
        unsigned x = exact_below(g.uniform(cfg.vtx_pt_max / 2 + 8, cfg.vtx_pt_max));
        unsigned big = exact_above(2 * x + 1 + g.uniform(0, 100));
        add(ev, a, big, counted());
        add(ev, b, x, counted());
        add(ev, b, x, counted());
        p.vertex = b - 1;
        TrackSettings open = cfg;
        open.vtx_pt_max = 1023;
        ZVertex raw = find_vertex(ev.tracks, open);
        env.expect(raw.found && static_cast<int>(raw.bin) == a - 1, n, "saturation case without the clamp", a - 1,
                   raw.bin);
        break;
      }
      case quality: {
        // vtx_qmin against larger tracks below it
        int a = pick(g, 1, 30), b = 0;
        do b = pick(g, 1, 30);
        while (std::abs(a - b) < 3);
        unsigned x = 0;
        for (int i = static_cast<int>(g.uniform(1, 2)); i > 0; --i) {
          unsigned pt = g.uniform(10, 50);
          add(ev, a, pt, q);
          x += pt;
        }
        add(ev, b, exact_above(x + g.uniform(1, 40)), q - 1);
        p.vertex = a - 1;
        TrackSettings lower = cfg;
        lower.vtx_qmin = q - 1;
        ZVertex wider = find_vertex(ev.tracks, lower);
        env.expect(wider.found && static_cast<int>(wider.bin) == b - 1, n, "quality case one below the cut", b - 1,
                   wider.bin);
        break;
      }
      case none:
        switch (g.uniform(0, 2)) {
          case 0: break;
          case 1:
            for (int i = static_cast<int>(g.uniform(1, 80)); i > 0; --i)
              add(ev, pick(g, 0, 31), g.uniform(1, 952), g.uniform(0, q - 1));
            break;
          default:
            for (int i = static_cast<int>(g.uniform(1, 20)); i > 0; --i) add(ev, pick(g, 0, 31), 0, counted());
            break;
        }
        p.vertex = kNoVertex;
        break;
      case lone: {
        int c = pick(g, 1, 30);
        add(ev, c - 1, g.uniform(1, 60), counted());
        add(ev, c, g.uniform(61, 300), counted());
        add(ev, c + 1, g.uniform(1, 60), counted());
        for (int i = static_cast<int>(g.uniform(0, 40)); i > 0; --i)
          add(ev, pick(g, 0, 31), g.uniform(1, 952), g.uniform(0, q - 1));
        p.vertex = c;
        break;
      }
      default:
        random_tracks(g, ev, static_cast<int>(g.uniform(1, 78)));
        clusters(ev, static_cast<int>(g.uniform(1, 3)));
        break;
    }
    bench.plans[n] = p;
  };

  bench.hook();
  env.start([&] {
    write_trk(env, cfg);
    bench.menu();
  });
  env.run_crossings(640);
  bench.finish();
  std::printf("vtx_pt_max %u, vtx_qmin %u\n", cfg.vtx_pt_max, cfg.vtx_qmin);
  bench.summary(8);
}

// trk_assoc
void test_trk_assoc(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  TrackSettings cfg;
  cfg.vtx_qmin = 1;
  cfg.vtx_dz = g.uniform(1, 5);
  cfg.deta = g.uniform(3, 5);
  cfg.dphi = g.uniform(3, 5);
  cfg.iso_deta = g.uniform(cfg.deta, 12);
  cfg.iso_dphi = g.uniform(cfg.dphi + 2, 14);
  cfg.iso_frac = g.uniform(8, 24);
  enum Kind { match_pileup, iso_pileup, dz_edge, no_vertex, mixed, kinds };
  TrkBench bench(env, {"pile-up track in the matching window", "pile-up track in the isolation window",
                       "tracks at vtx_dz and vtx_dz + 1", "no vertex found", "random tracks"});
  bench.timeline.push_back({0, cfg});

  // the tracks under test have quality 0, below vtx_qmin, so the vertex comes from its own group alone
  const int dz = static_cast<int>(cfg.vtx_dz);
  const int inner_eta = static_cast<int>(std::min(cfg.deta, cfg.iso_deta));
  const int inner_phi = static_cast<int>(std::min(cfg.dphi, cfg.iso_dphi));
  auto inside = [&](int ring, int col, int bin, unsigned pt) {
    return track_near(ring, col, pick(g, -inner_eta, inner_eta), pick(g, -inner_phi, inner_phi), bin, 0, pt);
  };
  auto iso_only = [&](int ring, int col, int bin, unsigned pt) {
    return track_near(ring, col, pick(g, -static_cast<int>(cfg.iso_deta), cfg.iso_deta),
                      either_side(g, cfg.dphi + 1, cfg.iso_dphi), bin, 0, pt);
  };

  env.generator = [&](Event& ev, uint64_t n) {
    if (n % 4) {
      random_tracks(g, ev, static_cast<int>(g.uniform(0, 60)));
      return;
    }
    bench.tag(ev);
    Plan p;
    p.kind = static_cast<int>((n / 4) % kinds);
    int v = pick(g, dz + 1, 30 - dz);
    if (p.kind != no_vertex) {
      vertex_group(g, ev, v, 1, 100, 300, 79);
      p.vertex = v;
    } else {
      p.vertex = kNoVertex;
    }
    auto at = positions(g, 2);
    auto cluster = [&](int i, const std::string& what) {
      Placed c;
      c.ring = at[i].first;
      c.col = at[i].second;
      c.et = buildable(g.uniform(40, 300));
      c.what = what;
      put_cluster(ev, c.ring, c.col, c.et);
      return c;
    };
    int near = pick(g, -dz, dz), far = g.chance(0.5) ? dz + 1 : -dz - 1;
    switch (p.kind) {
      case match_pileup: {
        Placed c = cluster(0, "associated good track, larger pile-up track beside it");
        place(g, ev, inside(c.ring, c.col, v + near, exact_above(c.et)));
        place(g, ev, inside(c.ring, c.col, v + far, exact_above(2 * c.et + g.uniform(10, 100))));
        c.cat[0][0] = c.cat[0][1] = 2;
        c.cat[1][0] = c.cat[1][1] = 1;
        c.all_iso(0);
        c.iso[1][1] = 1;
        p.clusters.push_back(c);
        break;
      }
      case iso_pileup: {
        Placed c = cluster(0, "associated good track, pile-up track in the isolation window only");
        place(g, ev, inside(c.ring, c.col, v + near, exact_above(c.et)));
        place(g, ev, iso_only(c.ring, c.col, v + far, exact_above(c.et + g.uniform(0, 300))));
        c.all_cat(1);
        c.iso[0][0] = c.iso[1][0] = 0;
        c.iso[0][1] = c.iso[1][1] = 1;
        p.clusters.push_back(c);
        break;
      }
      case dz_edge: {
        Placed a = cluster(0, "track at vtx_dz");
        place(g, ev, inside(a.ring, a.col, v + (g.chance(0.5) ? dz : -dz), exact_above(a.et)));
        a.all_cat(1);
        a.all_iso(1);
        p.clusters.push_back(a);
        Placed b = cluster(1, "track at vtx_dz + 1");
        place(g, ev, inside(b.ring, b.col, v + far, exact_above(b.et)));
        b.cat[0][0] = b.cat[0][1] = 1;
        b.cat[1][0] = b.cat[1][1] = 0;
        b.all_iso(1);
        b.iso[1][0] = 0;
        p.clusters.push_back(b);
        break;
      }
      case no_vertex: {
        Placed a = cluster(0, "good track, no vertex");
        place(g, ev, inside(a.ring, a.col, pick(g, 0, 31), exact_above(a.et)));
        a.cat[0][0] = a.cat[0][1] = 1;
        a.cat[1][0] = a.cat[1][1] = 0;
        a.all_iso(1);
        a.iso[1][0] = 0;
        p.clusters.push_back(a);
        Placed b = cluster(1, "isolation track, no vertex");
        place(g, ev, iso_only(b.ring, b.col, pick(g, 0, 31), exact_above(b.et + g.uniform(0, 300))));
        b.all_cat(0);
        b.iso[0][0] = b.iso[1][0] = 0;
        b.iso[0][1] = b.iso[1][1] = 1;
        p.clusters.push_back(b);
        break;
      }
      default:
        for (auto [ring, col] : at) {
          put_cluster(ev, ring, col, buildable(g.uniform(20, 300)));
          for (int i = static_cast<int>(g.uniform(1, 5)); i > 0; --i) {
            Track t = track_near(ring, col, pick(g, -12, 12), pick(g, -14, 14), v + pick(g, -dz - 2, dz + 2),
                                 g.uniform(0, 3), 0);
            t.pt_code = g.uniform(8, 200);
            place(g, ev, t);
          }
        }
        p.vertex = kAnyVertex;
        break;
    }
    bench.plans[n] = p;
  };

  std::map<std::pair<int, int>, std::vector<int>> by_setting;   // (assoc_match, assoc_iso) to records per kind
  bench.on_entries = [&](const RecordBeats&, uint64_t n, const std::vector<EgEntry>&) {
    auto it = bench.plans.find(n);
    if (it == bench.plans.end()) return;
    const TrackSettings& c = bench.cfg_at(n);
    auto& row = by_setting[{c.assoc_match, c.assoc_iso}];
    row.resize(kinds);
    ++row[it->second.kind];
  };

  bench.hook();
  env.start([&] {
    write_trk(env, cfg);
    bench.menu();
  });
  const std::pair<bool, bool> settings[] = {{false, false}, {true, false}, {false, true}, {true, true}};
  for (int s = 0; s < 4; ++s) {
    if (s) {
      cfg.assoc_match = settings[s].first;
      cfg.assoc_iso = settings[s].second;
      uint64_t from = swap_in(env, bench, cfg);
      env.run_to(env.grid(from) + 160);
      expect_active(env, cfg, "after the swap");
    }
    env.run_crossings(140);
  }
  bench.finish();
  std::printf("vtx_dz %u, windows %u/%u and %u/%u, iso_frac %u\n", cfg.vtx_dz, cfg.deta, cfg.dphi, cfg.iso_deta,
              cfg.iso_dphi, cfg.iso_frac);
  bench.summary(20);
  for (auto [match, iso] : settings) {
    auto& row = by_setting[{match, iso}];
    row.resize(kinds);
    for (int k = 0; k < kinds; ++k)
      env.expect(row[k] >= 4, 0,
                 "records of kind " + std::to_string(k) + " with assoc_match " + std::to_string(match) +
                     " and assoc_iso " + std::to_string(iso),
                 4, row[k]);
  }
}

// trk_iso
void test_trk_iso(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  TrackSettings cfg;
  // matching reaches further in eta and isolation further in phi, so each has a region of its own
  cfg.deta = g.uniform(5, 8);
  cfg.iso_deta = g.uniform(1, cfg.deta - 2);
  cfg.dphi = g.uniform(1, 4);
  cfg.iso_dphi = g.uniform(cfg.dphi + 2, 16);
  cfg.qmin = g.uniform(1, 3);
  cfg.iso_qmin = g.uniform(1, 3);
  cfg.iso_frac = g.uniform(8, 80);
  enum Kind { best_in, best_out, tie, eighty, qmin_cut, iso_qmin_cut, frac_edge, menus, kinds };
  TrkBench bench(env, {"best track in the isolation set", "best track outside the isolation set",
                       "equal pT in and out of the isolation set", "80 tracks in one window", "qmin at the cut",
                       "iso_qmin at the cut", "iso_frac at equality", "random tracks"});
  bench.timeline.push_back({0, cfg});

  const int de_in = static_cast<int>(cfg.iso_deta), de_out = static_cast<int>(cfg.deta);
  const int dp_in = static_cast<int>(cfg.dphi), dp_out = static_cast<int>(cfg.iso_dphi);
  const unsigned top = 3;
  auto both = [&](const Placed& c, unsigned quality, unsigned pt) {
    return track_near(c.ring, c.col, pick(g, -de_in, de_in), pick(g, -dp_in, dp_in), pick(g, 0, 31), quality, pt);
  };
  auto match_only = [&](const Placed& c, unsigned quality, unsigned pt) {
    return track_near(c.ring, c.col, either_side(g, de_in + 1, de_out), pick(g, -dp_in, dp_in), pick(g, 0, 31),
                      quality, pt);
  };
  auto iso_only = [&](const Placed& c, unsigned quality, unsigned pt) {
    return track_near(c.ring, c.col, pick(g, -de_in, de_in), either_side(g, dp_in + 1, dp_out), pick(g, 0, 31),
                      quality, pt);
  };
  auto iso_sum = [&](Event& ev, const Placed& c, unsigned total) {
    for (unsigned pt : split_exact(g, total, kPtTop)) place(g, ev, iso_only(c, top, pt));
  };
  // best track outside the set
  auto outsider = [&](const Placed& c, unsigned pt) {
    if (cfg.qmin < cfg.iso_qmin && g.chance(0.5)) return both(c, g.uniform(cfg.qmin, cfg.iso_qmin - 1), pt);
    return match_only(c, top, pt);
  };

  env.generator = [&](Event& ev, uint64_t n) {
    if (n % 4) {
      random_tracks(g, ev, static_cast<int>(g.uniform(0, 60)));
      return;
    }
    bench.tag(ev);
    Plan p;
    p.kind = static_cast<int>((n / 4) % kinds);
    // no e/gamma in every other random crossing
    int clusters = p.kind != menus ? 2 : (n / 4 / kinds) % 2 ? static_cast<int>(g.uniform(1, 4)) : 0;
    auto at = positions(g, clusters);
    auto cluster = [&](int i, unsigned et, const std::string& what) {
      Placed c;
      c.ring = at[i].first;
      c.col = at[i].second;
      c.et = et;
      c.what = what;
      put_cluster(ev, c.ring, c.col, et);
      return c;
    };
    switch (p.kind) {
      case best_in:
      case tie: {
        // S = R passes, R + p fails
        Placed c = cluster(0, buildable(g.uniform(40, 600)), p.kind == tie ? "tie" : "best track inside");
        unsigned limit = cfg.iso_frac * c.et / 64;
        unsigned rest = limit - g.uniform(0, std::min(limit, 5u));
        unsigned pt = exact_above(g.uniform(std::max(20u, c.et / 2), std::min(kPtTop, 2 * c.et)));
        iso_sum(ev, c, rest);
        if (p.kind == tie) {
          int first = g.free_track_slot(ev);
          ev.tracks[first].valid = true;
          int second = g.free_track_slot(ev);
          int low = std::min(first, second), high = std::max(first, second);
          bool iso_low = g.chance(0.5);
          ev.tracks[low] = iso_low ? both(c, top, pt) : outsider(c, pt);
          ev.tracks[high] = iso_low ? outsider(c, pt) : both(c, top, pt);
        } else {
          place(g, ev, both(c, top, pt));
        }
        c.all_iso(1);
        p.clusters.push_back(c);
        break;
      }
      case best_out: {
        // S = R fails, R - p passes
        Placed c = cluster(0, buildable(g.uniform(40, 600)), "best track outside");
        unsigned rest = cfg.iso_frac * c.et / 64 + g.uniform(1, 5);
        iso_sum(ev, c, rest);
        place(g, ev, outsider(c, exact_above(g.uniform(rest, kPtTop - 8))));
        c.all_iso(0);
        p.clusters.push_back(c);
        break;
      }
      case eighty: {
        if ((n / 4 / kinds) % 2 == 0) {
          // 79 tracks of the set sum to 65536 + k and the best track is outside it, so a sum
          // kept in 15 or 16 bits would wrap to k and pass the cut
          unsigned k = g.uniform(20, 100);
          Placed c = cluster(0, buildable(std::max(40u, (64 * k + cfg.iso_frac - 1) / cfg.iso_frac)),
                             "79 tracks over 65536 in the set");
          std::vector<unsigned> parts = greedy_exact(65536 + k, 944);
          parts.resize(79, 0);
          for (int i = 0; i < 79; ++i) ev.tracks[i] = both(c, top, parts[i]);
          ev.tracks[79] = match_only(c, top, kPtTop);
          std::swap(ev.tracks[79], ev.tracks[g.uniform(0, 79)]);
          c.all_iso(0);
          p.clusters.push_back(c);
        } else {
          Placed c = cluster(0, buildable(g.uniform(40, 1500)), "80 tracks in the set");
          for (int i = 0; i < kTracks; ++i) ev.tracks[i] = both(c, top, g.uniform(500, kPtTop));
          c.all_iso(0);
          p.clusters.push_back(c);
        }
        break;
      }
      case qmin_cut: {
        Placed a = cluster(0, buildable(g.uniform(40, 400)), "track at qmin");
        place(g, ev, both(a, cfg.qmin, exact_above(a.et)));
        a.all_cat(1);
        p.clusters.push_back(a);
        Placed b = cluster(1, buildable(g.uniform(40, 400)), "track at qmin - 1");
        place(g, ev, both(b, cfg.qmin - 1, exact_above(b.et)));
        b.all_cat(0);
        p.clusters.push_back(b);
        break;
      }
      case iso_qmin_cut: {
        Placed a = cluster(0, buildable(g.uniform(40, 600)), "isolation track at iso_qmin");
        place(g, ev, iso_only(a, cfg.iso_qmin, exact_above(cfg.iso_frac * a.et / 64 + g.uniform(1, 50))));
        a.all_cat(0);
        a.all_iso(0);
        p.clusters.push_back(a);
        Placed b = cluster(1, buildable(g.uniform(40, 600)), "isolation track at iso_qmin - 1");
        place(g, ev, iso_only(b, cfg.iso_qmin - 1, exact_above(cfg.iso_frac * b.et / 64 + g.uniform(1, 50))));
        b.all_cat(0);
        b.all_iso(1);
        p.clusters.push_back(b);
        break;
      }
      case frac_edge: {
        // E = 64 j, so 64 S can equal iso_frac E
        for (int i = 0; i < 2; ++i) {
          unsigned j = g.uniform(1, 14);
          Placed c = cluster(i, 64 * j, i ? "64 S one above iso_frac E" : "64 S equal to iso_frac E");
          unsigned rest = cfg.iso_frac * j + i;
          if (g.chance(0.5)) place(g, ev, both(c, top, exact_above(g.uniform(20, 900))));
          iso_sum(ev, c, rest);
          c.all_iso(i ? 0 : 1);
          p.clusters.push_back(c);
        }
        break;
      }
      default:
        for (auto [ring, col] : at) {
          put_cluster(ev, ring, col, buildable(g.uniform(20, 400)));
          tracks_around(g, ev, ring, col, static_cast<int>(g.uniform(0, 6)), 12);
        }
        break;
    }
    bench.plans[n] = p;
  };

  // algorithms 1 to 8 stay masked and show in the bits before prescale
  struct Cond {
    int index;
    std::string name;
    std::function<bool(const std::vector<EgEntry>&, bool)> eval;   // e/gamma list, muon present
  };
  auto pass = [](const EgEntry& e, unsigned select) {
    return e.valid && ((select >> e.cat) & 1u) && (!(select & 8u) || e.iso);
  };
  auto count = [&](unsigned select, unsigned least) {
    return [=](const std::vector<EgEntry>& eg, bool) {
      unsigned k = 0;
      for (const EgEntry& e : eg) k += pass(e, select);
      return k >= least;
    };
  };
  auto with_muon = [&](unsigned select) {
    return [=](const std::vector<EgEntry>& eg, bool mu) {
      for (int i = 0; i < 4; ++i)
        if (pass(eg[i], select) && mu) return true;
      return false;
    };
  };
  auto eg_pair = [&](unsigned a, unsigned b) {
    return [=](const std::vector<EgEntry>& eg, bool) {
      for (int i = 0; i < 4; ++i)
        for (int j = 0; j < 4; ++j)
          if (i != j && pass(eg[i], a) && pass(eg[j], b)) return true;
      return false;
    };
  };
  const PairLeg any_muon{muon, 0, 0, 127, 0};
  const PairLeg eg_iso{egamma, 0, 0, 127, 0x0F}, eg_any{egamma, 0, 0, 127, 0x07};
  const std::vector<Cond> conds = {
      {1, "isolated e/gamma", count(0x0F, 1)},
      {2, "e/gamma, no isolation bit", count(0x07, 1)},
      {3, "isolated e/gamma without a track", count(0x09, 1)},
      {4, "two isolated e/gamma of category 0 or 1", count(0x0B, 2)},
      {5, "pair, isolated e/gamma and muon", with_muon(0x0F)},
      {6, "pair, muon and isolated e/gamma", with_muon(0x0F)},
      {7, "pair, e/gamma and isolated e/gamma", eg_pair(0x07, 0x0F)},
      {8, "pair, e/gamma and muon, no isolation bit", with_muon(0x07)},
  };
  std::map<int, int> true_seen, false_seen;
  int bit_mattered = 0, pair_bit_mattered = 0;
  bench.on_entries = [&](const RecordBeats& r, uint64_t n, const std::vector<EgEntry>& eg) {
    bool mu = false;
    for (int k = 0; k < 4; ++k) mu = mu || (record_half(r, 17, k) >> 31);
    std::map<int, bool> value;
    for (const Cond& c : conds) {
      bool want = c.eval(eg, mu), got = (r[1] >> c.index) & 1u;
      env.expect(got == want, n, "record algorithm " + std::to_string(c.index) + ", " + c.name, want, got);
      ++(want ? true_seen : false_seen)[c.index];
      value[c.index] = want;
    }
    bit_mattered += value[2] && !value[1];
    pair_bit_mattered += value[8] && !value[5];
  };

  bench.hook();
  env.start([&] {
    write_trk(env, cfg);
    bench.menu();
    env.write_cond(1, cond_count(egamma, 0, 0, 31, 0x0F, 1));
    env.write_cond(2, cond_count(egamma, 0, 0, 31, 0x07, 1));
    env.write_cond(3, cond_count(egamma, 0, 0, 31, 0x09, 1));
    env.write_cond(4, cond_count(egamma, 0, 0, 31, 0x0B, 2));
    env.write_cond(5, cond_pair(eg_iso, any_muon, PairWindows{}));
    env.write_cond(6, cond_pair(any_muon, eg_iso, PairWindows{}));
    env.write_cond(7, cond_pair(eg_any, eg_iso, PairWindows{}));
    env.write_cond(8, cond_pair(eg_any, any_muon, PairWindows{}));
    for (int a = 1; a <= 8; ++a) env.write_algo(a, {a, a, a, a}, 127, kFirstOnly, 256);
  });
  env.run_crossings(560);
  bench.finish();
  std::printf("windows %u/%u and %u/%u, qmin %u, iso_qmin %u, iso_frac %u\n", cfg.deta, cfg.dphi, cfg.iso_deta,
              cfg.iso_dphi, cfg.qmin, cfg.iso_qmin, cfg.iso_frac);
  bench.summary(12);
  for (const Cond& c : conds) {
    std::printf("condition %d, %s: true %d, false %d\n", c.index, c.name.c_str(), true_seen[c.index],
                false_seen[c.index]);
    env.expect(true_seen[c.index] >= 5 && false_seen[c.index] >= 5, 0,
               "records with condition " + std::to_string(c.index) + " (" + c.name + ") true and false", 5,
               std::min(true_seen[c.index], false_seen[c.index]));
  }
  env.expect(bit_mattered >= 5, 0, "records where selection bit 3 turned a count false", 5, bit_mattered);
  env.expect(pair_bit_mattered >= 5, 0, "records where selection bit 3 turned a pair false", 5, pair_bit_mattered);
}

// trk_swap
void test_trk_swap(Env& env) {
  Gen& g = env.gen;
  random_skews(env, 0, 12);
  TrackSettings cfg;
  cfg.vtx_qmin = 1;
  cfg.vtx_dz = g.uniform(1, 4);
  enum Kind { edge, mixed, kinds };
  TrkBench bench(env, {"association switch case", "random tracks"});
  bench.timeline.push_back({0, cfg});
  const int dz = static_cast<int>(cfg.vtx_dz);
  uint64_t marker_n = ~0ull;

  env.generator = [&](Event& ev, uint64_t n) {
    bool beside = n + 1 == marker_n || n == marker_n;
    if (n % 4 && !beside) {
      random_tracks(g, ev, static_cast<int>(g.uniform(0, 60)));
      return;
    }
    bench.tag(ev);
    Plan p;
    p.kind = beside || g.chance(0.3) ? edge : mixed;
    int v = pick(g, dz + 1, 30 - dz);
    vertex_group(g, ev, v, 1, 100, 300, 79);
    p.vertex = v;
    auto at = positions(g, p.kind == edge ? 1 : 3);
    if (p.kind == edge) {
      Placed c;
      c.ring = at[0].first;
      c.col = at[0].second;
      c.et = buildable(g.uniform(40, 300));
      c.what = "associated good track and a larger pile-up track";
      put_cluster(ev, c.ring, c.col, c.et);
      auto inside = [&](int bin, unsigned pt) {
        return track_near(c.ring, c.col, pick(g, -4, 4), pick(g, -4, 4), bin, 0, pt);
      };
      place(g, ev, inside(v + pick(g, -dz, dz), exact_above(c.et)));
      place(g, ev, inside(v + (g.chance(0.5) ? dz + 1 : -dz - 1), exact_above(2 * c.et + g.uniform(10, 100))));
      // category 1 and isolated with association, 2 and not isolated without
      c.cat[0][0] = 2;
      c.cat[1][1] = 1;
      c.iso[0][0] = 0;
      c.iso[1][1] = 1;
      p.clusters.push_back(c);
    } else {
      for (auto [ring, col] : at) {
        put_cluster(ev, ring, col, buildable(g.uniform(20, 300)));
        for (int i = static_cast<int>(g.uniform(1, 5)); i > 0; --i) {
          Track t = track_near(ring, col, pick(g, -10, 10), pick(g, -10, 10), v + pick(g, -dz - 2, dz + 2), 0, 0);
          t.pt_code = g.uniform(8, 200);
          place(g, ev, t);
        }
      }
    }
    bench.plans[n] = p;
  };

  const int rounds = 4;
  std::map<uint64_t, std::pair<int, int>> sides;   // grid index to round and side of the marker
  int recorded[rounds][2] = {};
  bench.on_entries = [&](const RecordBeats&, uint64_t n, const std::vector<EgEntry>&) {
    auto it = sides.find(n);
    if (it != sides.end()) ++recorded[it->second.first][it->second.second];
  };

  bench.hook();
  env.start([&] {
    write_trk(env, cfg);
    bench.menu();
  });
  for (int round = 0; round < rounds; ++round) {
    env.run_crossings(g.uniform(20, 40));
    cfg.assoc_match = cfg.assoc_iso = round % 2 == 0;
    marker_n = swap_in(env, bench, cfg);
    sides[marker_n - 1] = {round, 0};
    sides[marker_n] = {round, 1};
    env.run_to(env.grid(marker_n) + 160);
    expect_active(env, cfg, "after swap " + std::to_string(round));
  }
  env.run_crossings(30);

  // writable bits
  const std::pair<uint32_t, uint32_t> ones[] = {
      {EUL_BANK_TRK_WINDOW, 0x0003FF7Fu}, {EUL_BANK_TRK_VTX, 0xDF0303FFu}, {EUL_BANK_TRK_ISO, 0xFF03FF7Fu}};
  for (auto [off, want] : ones) {
    env.write_ok(EUL_SHADOW(off), ~0u);
    ApbResult r = env.read(EUL_SHADOW(off));
    env.expect(!r.err && r.rdata == want, 0, "track register " + std::to_string(off) + " written with ones", want,
               r.rdata);
  }
  bench.finish();

  std::printf("vtx_dz %u\n", cfg.vtx_dz);
  bench.summary(4);
  for (int r = 0; r < rounds; ++r)
    for (int k = 0; k < 2; ++k)
      env.expect(recorded[r][k] == 1, 0,
                 std::string("records of the crossing ") + (k ? "of the marker" : "before the marker") + " in round " +
                     std::to_string(r),
                 1, recorded[r][k]);
}

}  // namespace tb
