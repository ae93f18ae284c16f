#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "env.h"
#include "eul_regs.h"
#include "stim.h"

namespace tb {

namespace {

std::string hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%04x", v);
  return text;
}

// implemented bits and reset values, written out from the register tables of the
// interface specification rather than taken from the header
struct BankReg {
  uint32_t off, bits, reset;
  std::string name;
};

std::vector<BankReg> bank_map() {
  std::vector<BankReg> map;
  auto add = [&](uint32_t off, uint32_t bits, uint32_t reset, const std::string& name) {
    map.push_back({off, bits, reset, name});
  };
  add(0x000, 0x000000FF, 4, "CAL_OCC_THR");
  for (uint32_t r = 0; r < 20; ++r) add(0x004 + 4 * r, 0x0000FFFF, 0x4040, "CAL_GAIN[" + std::to_string(r) + "]");
  add(0x060, 0x000003FF, 8, "EGC_SEED_THR");
  add(0x064, 0x0000FFFF, 0x1008, "EGC_CUTS");
  add(0x080, 0x0000FFFF, 16, "JET_THR");
  for (uint32_t q = 0; q < 4; ++q) add(0x084 + 4 * q, 0xFFFFFFFF, 0, "JET_PU_DENSITY[" + std::to_string(q) + "]");
  add(0x0A0, 0x0000FFFF, 16, "SUM_HT_JET_THR");
  const char* sums[4] = {"SUM_ET_THR", "SUM_HT_THR", "SUM_MET2_THR", "SUM_MHT2_THR"};
  for (uint32_t s = 0; s < 4; ++s)
    for (uint32_t t = 0; t < 8; ++t)
      add(0x0C0 + 0x20 * s + 4 * t, 0xFFFFFFFF, 0xFFFFFFFF, std::string(sums[s]) + "[" + std::to_string(t) + "]");
  add(0x140, 0x0003FF7F, 0x0404, "TRK_WINDOW");
  add(0x144, 0x0000FFFF, 0x2008, "TRK_RATIO");
  add(0x148, 0xDF0303FF, 0x020003FF, "TRK_VTX");
  add(0x14C, 0xFF03FF7F, 0x10000808, "TRK_ISO");
  for (uint32_t t = 0; t < 4; ++t) add(0x160 + 4 * t, 0x000001FF, 0x1FF, "MUO_PT_THR[" + std::to_string(t) + "]");
  add(0x170, 0x0000FF7F, 0x0202, "MUO_DUP");
  add(0x174, 0x0000FFFF, 64, "MUO_ISO_THR");
  add(0x180, 0xFFFFFFFF, 0, "GDL_MASK0");
  add(0x184, 0xFFFFFFFF, 0, "GDL_MASK1");
  for (uint32_t r = 0; r < 4; ++r) add(0x1A0 + 4 * r, 0x00FF01FF, 0, "TCS_RULE[" + std::to_string(r) + "]");
  add(0x1C0, 0x00001FFF, 16, "TAU_SEED_THR");
  add(0x1C4, 0x000000FF, 16, "TAU_ISO_FRAC");
  return map;
}

enum class Access { ro, wo, rw, rw1c };

struct GlobalReg {
  uint32_t addr, bits, reset;
  Access access;
  std::string name;
};

std::vector<GlobalReg> global_map() {
  std::vector<GlobalReg> map;
  auto add = [&](uint32_t addr, uint32_t bits, uint32_t reset, Access access, const std::string& name) {
    map.push_back({addr, bits, reset, access, name});
  };
  // counters and state first: the crossing counter steps from the second crossing after reset
  add(0x0010, 0x00000FFF, 0, Access::ro, "XING");
  add(0x0014, 0xFFFFFFFF, 0, Access::ro, "ORBIT");
  add(0x0018, 0xFFFFFFFF, 0, Access::ro, "EVENT_CNT");
  add(0x001C, 0xFFFFFFFF, 0, Access::ro, "DEAD_CNT");
  add(0x0000, 0xFFFFFFFF, 0x45554C31, Access::ro, "ID");
  add(0x0004, 0, 0, Access::wo, "CTRL");
  add(0x0008, 0x00000F3F, 0, Access::ro, "STATUS");
  add(0x000C, 0x00000007, 0, Access::rw1c, "EVENTS");
  const uint32_t lanes[3] = {0xFFFFFFFF, 0xFFFFFFFF, 0x00000FFF};
  for (uint32_t w = 0; w < 3; ++w) {
    std::string i = std::to_string(w);
    add(0x0020 + 4 * w, lanes[w], lanes[w], Access::rw, "LANE_EN" + i);
    add(0x0030 + 4 * w, lanes[w], 0, Access::ro, "LANE_LOCK" + i);
    add(0x0040 + 4 * w, lanes[w], 0, Access::rw1c, "LANE_ERR" + i);
    add(0x0050 + 4 * w, lanes[w], 0, Access::ro, "LANE_MASK" + i);
  }
  for (uint32_t l = 0; l < 76; ++l) add(0x0100 + 4 * l, 0xFFFF007F, 0, Access::ro, "LANE_STAT[" + std::to_string(l) + "]");
  add(0x0300, 0, 0, Access::wo, "SPY_CTRL");
  add(0x0304, 0x00000F1F, 0, Access::ro, "SPY_STATUS");
  add(0x0308, 0x00000FFF, 0, Access::rw, "SPY_START");
  add(0x030C, 0x0000000F, 12, Access::rw, "SPY_COUNT");
  for (uint32_t w = 0; w < 3; ++w) add(0x0310 + 4 * w, lanes[w], 0, Access::rw, "SPY_MODE" + std::to_string(w));
  add(0x031C, 0x0000007F, 0, Access::rw, "SPY_ROW");
  return map;
}

// tables: implemented bits of word w
struct Table {
  uint32_t base, words;
  std::string name;
};

const Table kTables[6] = {{0x4000, 80, "CAL_MASK"},  {0x4800, 320, "CAL_PU"},   {0x6000, 1024, "GDL_COND"},
                          {0x7000, 256, "GDL_ALGO"}, {0x7400, 256, "BDT_NODE"}, {0x7800, 256, "BDT_LEAF"}};

uint32_t table_bits(int table, uint32_t w) {
  // condition bits [55:54], [95:94] and [127:126] and words 6 and 7 are reserved
  static const uint32_t cond[8] = {0xFFFFFFFF, 0xFF3FFFFF, 0x3FFFFFFF, 0x3FFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0, 0};
  static const uint32_t algo[4] = {0x7F7F7F7F, 0x0000007F, 0xFFFFFFFF, 0x00FFFFFF};
  switch (table) {
    case 0: return 0xFFFFFFFF;
    case 1: return 0x0000FFFF;
    case 2: return cond[w % 8];
    case 3: return algo[w % 4];
    case 4: return w % 16 == 15 ? 0 : 0x003FFFFF;
    default: return 0x00000FFF;
  }
}

uint32_t strobe_bits(uint8_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; ++b)
    if ((strb >> b) & 1u) m |= 0xFFu << (8 * b);
  return m;
}

class Walk {
 public:
  explicit Walk(Env& e) : env(e) {}
  Env& env;

  uint64_t here() const { return env.xings.empty() ? 0 : env.xings.back().index; }

  uint32_t read(uint32_t addr, const std::string& what) {
    ApbResult r = env.read(addr);
    env.expect(!r.err, here(), what + " read pslverr_o", 0, 1);
    return r.rdata;
  }

  void expect_read(uint32_t addr, uint32_t want, const std::string& what) {
    uint32_t got = read(addr, what);
    env.expect(got == want, here(), what, want, got);
  }

  void expect_refused(bool write, uint32_t addr, uint32_t data, uint8_t strb, const std::string& what) {
    ApbResult r = env.access(write, addr, data, strb);
    env.expect(r.err, here(), what + " pslverr_o", 1, 0);
    env.expect(r.rdata == 0, here(), what + " prdata_o with pslverr_o", 0, r.rdata);
  }

  void expect_write(uint32_t addr, uint32_t data, uint8_t strb, const std::string& what) {
    ApbResult r = env.write(addr, data, strb);
    env.expect(!r.err, here(), what + " pslverr_o", 0, 1);
  }

  // write, read back: the implemented bits of the merged value, reserved bits 0
  uint32_t rw(uint32_t addr, uint32_t bits, uint32_t held, uint32_t data, uint8_t strb, const std::string& what) {
    uint32_t m = strobe_bits(strb);
    uint32_t want = ((held & ~m) | (data & m)) & bits;
    expect_write(addr, data, strb, what + " write " + hex(data) + " strobes " + std::to_string(strb));
    expect_read(addr, want, what + " after writing " + hex(data) + " with strobes " + std::to_string(strb));
    return want;
  }

  // ones, zeros, a walking one, a random word and each byte alone; returns the value held
  uint32_t patterns(uint32_t addr, uint32_t bits, uint32_t held, bool walking, const std::string& what) {
    held = rw(addr, bits, held, 0xFFFFFFFFu, 0xF, what);
    held = rw(addr, bits, held, 0, 0xF, what);
    if (walking)
      for (int b = 0; b < 32; ++b) held = rw(addr, bits, held, 1u << b, 0xF, what);
    held = rw(addr, bits, held, env.gen.uniform(0, 0xFFFFFFFFu), 0xF, what);
    for (int b = 0; b < 4; ++b) held = rw(addr, bits, held, ~held, static_cast<uint8_t>(1u << b), what);
    held = rw(addr, bits, held, env.gen.uniform(0, 0xFFFFFFFFu), static_cast<uint8_t>(env.gen.uniform(0, 15)), what);
    return held;
  }
};

}  // namespace

// csr_map: the whole register map, its reset values, implemented bits, byte strobes and refusals
void test_csr_map(Env& env) {
  Walk walk(env);
  Gen& g = env.gen;
  const std::vector<BankReg> banks = bank_map();
  const std::vector<GlobalReg> globals = global_map();

  // the bank map agrees with the model's
  for (const BankReg& r : banks)
    env.expect(eul::bank_reg_mask(r.off) == r.bits && eul::bank_reg_reset(r.off) == r.reset, 0,
               "model map of " + r.name, r.bits, eul::bank_reg_mask(r.off));

  // reset values
  env.reset(4);
  for (const GlobalReg& r : globals) {
    uint32_t got = walk.read(r.addr, r.name);
    // STATUS bit 2 and SPY_STATUS bit 4 show the clears after reset
    uint32_t open = r.addr == 0x0008 ? 0x4u : r.addr == 0x0304 ? 0x10u : 0;
    env.expect((got & ~open) == r.reset, 0, "reset value of " + r.name, r.reset, got & ~open);
  }
  for (const BankReg& r : banks)
    for (uint32_t base : {0x1000u, 0x2000u})
      walk.expect_read(base + r.off, r.reset, std::string(base == 0x1000 ? "shadow " : "active ") + r.name + " reset");
  std::vector<uint32_t> cleared;
  for (int t = 0; t < 6; ++t)
    for (uint32_t w : {0u, kTables[t].words - 1, g.uniform(1, kTables[t].words - 2)})
      cleared.push_back(kTables[t].base + 4 * w);
  for (uint32_t w : {0u, 127u, g.uniform(1, 126)}) cleared.push_back(0x8000 + 4 * w);
  for (uint32_t l : {0u, 75u, g.uniform(1, 74)}) cleared.push_back(0x9000 + 8 * l), cleared.push_back(0x9004 + 8 * l);
  for (uint32_t j = 0; j < 4; ++j) cleared.push_back(0x9400 + 16 * g.uniform(0, 11) + 4 * j);
  for (uint32_t a : cleared) walk.expect_read(a, 0, "table or window word " + hex(a) + " after reset");

  // unmapped words of the register page and of both bank windows, in full
  std::vector<uint32_t> unmapped;
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    bool mapped = a <= 0x1C || (a >= 0x20 && a <= 0x28) || (a >= 0x30 && a <= 0x38) || (a >= 0x40 && a <= 0x48) ||
                  (a >= 0x50 && a <= 0x58) || (a >= 0x100 && a < 0x100 + 4 * 76) || (a >= 0x300 && a <= 0x31C);
    if (!mapped) unmapped.push_back(a);
  }
  for (uint32_t off = 0; off < 0x1000; off += 4) {
    bool mapped = false;
    for (const BankReg& r : banks) mapped |= r.off == off;
    if (!mapped) unmapped.push_back(0x1000 + off), unmapped.push_back(0x2000 + off);
  }
  // the gaps between and past the tables, the rate counters and the spy window, at their edges and inside
  const std::array<std::pair<uint32_t, uint32_t>, 8> gaps = {{{0x3000, 0x4000},
                                                              {0x4140, 0x4800},
                                                              {0x4D00, 0x6000},
                                                              {0x7C00, 0x8000},
                                                              {0x8200, 0x9000},
                                                              {0x9260, 0x9400},
                                                              {0x94C0, 0xA000},
                                                              {0xA000, 0x10000}}};
  for (auto& gap : gaps) {
    unmapped.push_back(gap.first);
    unmapped.push_back(gap.second - 4);
    for (int i = 0; i < 3; ++i) unmapped.push_back(gap.first + 4 * g.uniform(0, (gap.second - gap.first) / 4 - 1));
  }
  for (uint32_t a : unmapped) {
    walk.expect_refused(false, a, 0, 0, "unmapped read " + hex(a));
    walk.expect_refused(true, a, 0xFFFFFFFFu, 0xF, "unmapped write " + hex(a));
  }

  // read-only registers, the active bank window and the rate counters refuse writes
  for (const GlobalReg& r : globals)
    if (r.access == Access::ro) walk.expect_refused(true, r.addr, 0xFFFFFFFFu, 0xF, "write to read-only " + r.name);
  for (const BankReg& r : banks) {
    uint8_t strb = static_cast<uint8_t>(g.uniform(1, 15));
    walk.expect_refused(true, 0x2000 + r.off, 0xFFFFFFFFu, strb, "write to active " + r.name);
  }
  for (uint32_t w : {0u, 127u, g.uniform(1, 126)})
    walk.expect_refused(true, 0x8000 + 4 * w, 0xFFFFFFFFu, 0xF, "write to RATE word " + std::to_string(w));

  // none of them changed a register; the crossing counter and STATUS move on their own
  for (const GlobalReg& r : globals)
    if (r.addr != 0x0010 && r.addr != 0x0008) walk.expect_read(r.addr, r.reset, r.name + " after the refused writes");
  for (uint32_t a : cleared) walk.expect_read(a, 0, "table or window word " + hex(a) + " after the refused writes");
  for (const BankReg& r : banks)
    for (uint32_t base : {0x1000u, 0x2000u})
      walk.expect_read(base + r.off, r.reset, r.name + " after the refused writes");
  walk.expect_read(0x000C, 0, "EVENTS after the refused writes");
  {
    uint32_t status = walk.read(0x0008, "STATUS");
    env.expect((status & 0x3u) == 0, 0, "STATUS bank and swap pending after the refused writes", 0, status & 3u);
  }

  // read-write global registers
  for (const GlobalReg& r : globals) {
    if (r.access != Access::rw) continue;
    bool count = r.addr == 0x030C;
    if (!count) {
      uint32_t held = walk.patterns(r.addr, r.bits, r.reset, true, r.name);
      walk.rw(r.addr, r.bits, held, r.reset, 0xF, r.name + " restored");
      continue;
    }
    // SPY_COUNT takes 1 to 12 only, and a refused write leaves it
    uint32_t held = r.reset;
    for (uint32_t v = 0; v < 16; ++v) {
      uint32_t data = v | (g.uniform(0, 0x0FFFFFFFu) << 4);
      if (v >= 1 && v <= 12)
        held = walk.rw(r.addr, r.bits, held, data, 0xF, r.name);
      else
        walk.expect_refused(true, r.addr, data, 0xF, "SPY_COUNT write of " + std::to_string(v));
      walk.expect_read(r.addr, held, "SPY_COUNT after writing " + std::to_string(v));
    }
    held = walk.rw(r.addr, r.bits, held, 0xFFFFFF05u, 0xE, r.name);
    held = walk.rw(r.addr, r.bits, held, 0x0000000Bu, 0x1, r.name);
    walk.expect_refused(true, r.addr, 0x000000F0u, 0x1, "SPY_COUNT byte write of 0");
    walk.expect_read(r.addr, held, "SPY_COUNT after a refused byte write");
    walk.rw(r.addr, r.bits, held, r.reset, 0xF, r.name + " restored");
  }

  // the spy window keeps 35 bits of a lane and 76 status bits of an entry
  {
    uint32_t row = g.uniform(0, 127), lane = g.uniform(0, 75), entry = g.uniform(0, 11);
    walk.rw(0x031C, 0x7F, 0, row, 0xF, "SPY_ROW");
    const std::array<std::pair<uint32_t, uint32_t>, 6> words = {{{0x9000 + 8 * lane, 0xFFFFFFFF},
                                                                 {0x9004 + 8 * lane, 0x7},
                                                                 {0x9400 + 16 * entry, 0xFFFFFFFF},
                                                                 {0x9404 + 16 * entry, 0xFFFFFFFF},
                                                                 {0x9408 + 16 * entry, 0xFFF},
                                                                 {0x940C + 16 * entry, 0}}};
    for (auto& w : words) {
      std::string what = "spy window word " + hex(w.first);
      for (uint32_t data : {0xFFFFFFFFu, g.uniform(0, 0xFFFFFFFFu), 0u}) {
        walk.expect_write(w.first, data, 0xF, what);
        walk.expect_read(w.first, data & w.second, what + " after writing " + hex(data));
      }
      walk.expect_refused(true, w.first, 0xFFFFFFFFu, static_cast<uint8_t>(g.uniform(0, 14)), what + " with partial strobes");
      walk.expect_read(w.first, 0, what + " after a refused write");
    }
    walk.rw(0x031C, 0x7F, row, 0, 0xF, "SPY_ROW");
  }

  // write-only registers read 0; a strobe that leaves out byte 0 leaves out every action bit
  walk.expect_write(0x0004, 0xFFFFFFFFu, 0xE, "CTRL write without byte 0");
  walk.expect_read(0x0004, 0, "CTRL");
  env.expect((walk.read(0x0008, "STATUS") & 0x2u) == 0, walk.here(), "swap pending after CTRL without byte 0", 0, 1);
  walk.expect_write(0x0300, 0xFFFFFFFFu, 0xE, "SPY_CTRL write without byte 0");
  walk.expect_write(0x0300, 0xFFFFFFFCu, 0xF, "SPY_CTRL write of reserved bits");
  walk.expect_read(0x0300, 0, "SPY_CTRL");
  walk.expect_refused(true, 0x0300, 0x3u, 0xF, "SPY_CTRL with ARM and DISARM");
  walk.expect_read(0x0304, 0, "SPY_STATUS after SPY_CTRL writes without ARM");

  // four rounds, two per bank: every bank register through its patterns in the shadow bank, a few
  // words of every table, then a swap at a marker and the copy
  struct Probe {
    int table;
    uint32_t word, held;
  };
  std::vector<Probe> probes;
  for (int t = 0; t < 6; ++t) {
    std::vector<uint32_t> words = {0, kTables[t].words - 1, g.uniform(1, kTables[t].words - 2)};
    if (t == 2) {
      uint32_t cond = g.uniform(1, 126);
      for (uint32_t j = 0; j < 8; ++j) words.push_back(8 * cond + j);
      words.push_back(8 * g.uniform(0, 127) + 6 + g.uniform(0, 1));
    }
    if (t == 3) {
      uint32_t algo = g.uniform(1, 62);
      for (uint32_t j = 0; j < 4; ++j) words.push_back(4 * algo + j);
    }
    if (t == 4) {
      words.push_back(16 * g.uniform(0, 15) + 15);
      words.push_back(16 * g.uniform(0, 15) + 14);
    }
    for (uint32_t w : words) probes.push_back({t, w, 0});
  }
  std::vector<uint32_t> held(banks.size());
  for (size_t i = 0; i < banks.size(); ++i) held[i] = banks[i].reset;
  std::array<std::vector<uint32_t>, 2> bank_value;
  bank_value[0] = held;
  bank_value[1] = held;

  for (int round = 0; round < 4; ++round) {
    int shadow = env.shadow_bank();
    std::string tag = " round " + std::to_string(round) + " bank " + std::to_string(shadow);
    std::vector<uint32_t>& value = bank_value[shadow];
    std::vector<uint32_t>& active = bank_value[1 - shadow];
    // the shadow bank was copied from the active one at the last swap
    value = active;

    for (size_t i = 0; i < banks.size(); ++i) {
      const BankReg& r = banks[i];
      uint32_t addr = 0x1000 + r.off;
      uint32_t v = walk.patterns(addr, r.bits, value[i], round < 2, "shadow " + r.name + tag);
      // the last value left: every implemented bit in the first two rounds, random in the others
      uint32_t last = round < 2 ? 0xFFFFFFFFu : g.uniform(0, 0xFFFFFFFFu);
      value[i] = walk.rw(addr, r.bits, v, last, 0xF, "shadow " + r.name + tag);
      walk.expect_read(0x2000 + r.off, active[i], "active " + r.name + " while the shadow is written" + tag);
    }

    for (Probe& p : probes) {
      const Table& t = kTables[p.table];
      uint32_t addr = t.base + 4 * p.word;
      uint32_t bits = table_bits(p.table, p.word);
      std::string what = t.name + " word " + std::to_string(p.word) + tag;
      // a table write must have every strobe
      for (uint32_t data : {0xFFFFFFFFu, 0u, g.uniform(0, 0xFFFFFFFFu)}) {
        walk.expect_write(addr, data, 0xF, what);
        walk.expect_read(addr, data & bits, what + " after writing " + hex(data));
      }
      uint32_t now = walk.read(addr, what);
      walk.expect_refused(true, addr, ~now, static_cast<uint8_t>(g.uniform(0, 14)), what + " with partial strobes");
      walk.expect_read(addr, now, what + " after a refused write");
      uint32_t last = round < 2 ? 0xFFFFFFFFu : g.uniform(0, 0xFFFFFFFFu);
      walk.expect_write(addr, last, 0xF, what);
      p.held = last & bits;
    }

    walk.expect_write(0x0004, 0x1u, 0x1, "SWAP write with byte 0");
    uint32_t status = walk.read(0x0008, "STATUS");
    env.expect((status & 0x2u) != 0, walk.here(), "swap pending" + tag, 1, 0);
    // while pending, a shadow write and a table read are refused and change nothing
    size_t victim = g.uniform(0, static_cast<unsigned>(banks.size() - 1));
    walk.expect_refused(true, 0x1000 + banks[victim].off, ~value[victim], 0xF, "shadow write while pending" + tag);
    const Probe& probe = probes[g.uniform(0, static_cast<unsigned>(probes.size() - 1))];
    walk.expect_refused(false, kTables[probe.table].base + 4 * probe.word, 0, 0, "table read while pending" + tag);
    walk.expect_refused(true, kTables[probe.table].base + 4 * probe.word, ~probe.held, 0xF,
                        "table write while pending" + tag);

    env.marker_next(static_cast<int>(g.uniform(0, 9)), 1);
    uint64_t limit = env.now() + 20 + kLatency + 50 + 20;
    do env.run(10);
    while ((walk.read(0x0008, "STATUS") & 0x2u) && env.now() < limit);
    status = walk.read(0x0008, "STATUS");
    env.expect((status & 0x3u) == static_cast<uint32_t>(shadow), walk.here(), "STATUS bank after the swap" + tag,
               static_cast<uint32_t>(shadow), status & 0x3u);

    // the written bank is active, and the shadow bank holds its copy
    for (size_t i = 0; i < banks.size(); ++i) {
      walk.expect_read(0x2000 + banks[i].off, value[i], "active " + banks[i].name + " after the swap" + tag);
      walk.expect_read(0x1000 + banks[i].off, value[i], "shadow " + banks[i].name + " copy after the swap" + tag);
    }
    for (const Probe& p : probes)
      walk.expect_read(kTables[p.table].base + 4 * p.word, p.held,
                       kTables[p.table].name + " word " + std::to_string(p.word) + " copy after the swap" + tag);
    env.run_crossings(4);
  }

  // EVENTS: an orbit marker and a resync off the crossing start and a strobe off the grid, then
  // the clear one byte at a time
  walk.expect_write(0x000C, 0xFFFFFFFFu, 0xF, "EVENTS clear");
  env.run_crossings(2);
  env.resync_pulse(env.next_grid(env.now() + 1, static_cast<int>(g.uniform(1, 9))), 1);
  env.run_crossings(3);
  env.marker_next(static_cast<int>(g.uniform(1, 9)), 1);
  env.run_crossings(3);
  env.strobe_flip.insert(env.next_grid(env.now() + 5, static_cast<int>(g.uniform(1, 9))));
  env.run_crossings(3);
  walk.expect_read(0x000C, 0x7, "EVENTS after three off-grid events");
  walk.expect_write(0x000C, 0xFFFFFFFFu, 0xE, "EVENTS clear without byte 0");
  walk.expect_read(0x000C, 0x7, "EVENTS after a clear without byte 0");
  walk.expect_write(0x000C, 0x2u, 0x1, "EVENTS clear of RESYNC_OFF");
  walk.expect_read(0x000C, 0x5, "EVENTS after the clear of RESYNC_OFF");
  walk.expect_write(0x000C, 0xFFFFFFFFu, 0x1, "EVENTS clear");
  walk.expect_read(0x000C, 0, "EVENTS after the clear");
  env.marker_next(0, 1);
  env.run_crossings(25);

  // LANE_ERR: one faulted lane in every byte, cleared one byte at a time
  const int faulted[10] = {3, 12, 21, 30, 33, 46, 53, 62, 66, 74};
  uint64_t n = env.grid_index(env.next_grid(env.now() + 30));
  for (int lane : faulted) {
    FrameFault f;
    f.crc = true;
    env.faults[{n + static_cast<uint64_t>(lane % 3), lane}] = f;
  }
  env.run_crossings(8);
  std::array<uint32_t, 3> sticky{};
  for (int lane : faulted) sticky[lane / 32] |= 1u << (lane % 32);
  for (int w = 0; w < 3; ++w) {
    walk.expect_read(0x0040 + 4 * w, sticky[w], "LANE_ERR" + std::to_string(w) + " after the faults");
    walk.expect_read(0x0050 + 4 * w, sticky[w], "LANE_MASK" + std::to_string(w) + " after the faults");
  }
  for (int w = 0; w < 3; ++w)
    for (int b = 0; b < 4; ++b) {
      if (!(sticky[w] & (0xFFu << (8 * b)))) continue;
      walk.expect_write(0x0040 + 4 * w, 0xFFFFFFFFu, static_cast<uint8_t>(1u << b),
                        "LANE_ERR" + std::to_string(w) + " clear of byte " + std::to_string(b));
      sticky[w] &= ~(0xFFu << (8 * b));
      env.run_crossings(2);
      for (int v = 0; v < 3; ++v) {
        walk.expect_read(0x0040 + 4 * v, sticky[v], "LANE_ERR" + std::to_string(v) + " after a byte clear");
        walk.expect_read(0x0050 + 4 * v, sticky[v], "LANE_MASK" + std::to_string(v) + " after a byte clear");
      }
    }
  env.run_crossings(4);
  env.finish();
}

}  // namespace tb
