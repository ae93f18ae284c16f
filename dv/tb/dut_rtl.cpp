#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vdut.h"
#include "dut.h"
#include "verilated.h"

// gate-level links name their netlist with -DEUL_DUT_KIND
#ifndef EUL_DUT_KIND
#define EUL_DUT_KIND "rtl"
#endif

namespace tb {

namespace {

class RtlDut : public Dut {
 public:
  RtlDut(int argc, char** argv) : context_(new VerilatedContext) {
    // random initial state unless the command line says otherwise
    std::vector<const char*> args(argv, argv + argc);
    bool reset_given = false;
    for (int i = 1; i < argc; ++i)
      if (!std::strncmp(argv[i], "+verilator+rand+reset+", 22)) reset_given = true;
    if (!reset_given) args.push_back("+verilator+rand+reset+2");
    for (int i = 1; i < argc; ++i)
      if (!std::strncmp(argv[i], "+seed=", 6))
        seed_arg_ = "+verilator+seed+" + std::to_string(2 * std::strtoull(argv[i] + 6, nullptr, 0) + 1);
    if (!seed_arg_.empty()) args.push_back(seed_arg_.c_str());
    context_->commandArgs(static_cast<int>(args.size()), args.data());
    // an assertion failure is counted and reported by the harness, so the
    // run goes on and shows what follows from it
    context_->errorLimit(1 << 30);
    top_.reset(new Vdut(context_.get(), "eul_top"));
    // a falling rst_ni at time zero, because an initial low level is no
    // edge to the asynchronous reset of the flops
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    context_->timeInc(1);
    top_->rst_ni = 0;
    top_->eval();
    context_->timeInc(1);
  }

  ~RtlDut() override { finish(); }

  void edge(const DutIn& in) override {
    top_->clk_i = 0;
    top_->rst_ni = in.rst_n;
    top_->strobe_i = in.strobe;
    top_->orbit_i = in.orbit;
    top_->resync_i = in.resync;
    top_->daq_busy_i = in.daq_busy;
    pack_lanes(in);
    top_->m_axis_tready_i = in.tready;
    top_->psel_i = in.psel;
    top_->penable_i = in.penable;
    top_->pwrite_i = in.pwrite;
    top_->paddr_i = in.paddr;
    top_->pprot_i = 0;
    top_->pwdata_i = in.pwdata;
    top_->pstrb_i = in.pstrb;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);

    out_.l1a_valid = top_->l1a_valid_o;
    out_.l1a_accept = top_->l1a_accept_o;
    out_.l1a_xnum = top_->l1a_xnum_o;
    out_.l1a_algo = top_->l1a_algo_o;
    out_.tvalid = top_->m_axis_tvalid_o;
    out_.tlast = top_->m_axis_tlast_o;
    out_.tdata = top_->m_axis_tdata_o;
    out_.prdata = top_->prdata_o;
    out_.pready = top_->pready_o;
    out_.pslverr = top_->pslverr_o;
  }

  const DutOut& out() const override { return out_; }
  const char* kind() const override { return EUL_DUT_KIND; }
  int assertion_failures() const override { return context_->errorCount(); }

  void finish() override {
    if (top_ && !finished_) {
      top_->final();
      finished_ = true;
    }
  }

 private:
  void pack_lanes(const DutIn& in) {
    constexpr int kWords = (kLanes * 35 + 31) / 32;
    uint32_t words[kWords] = {};
    uint32_t valid[3] = {};
    for (int l = 0; l < kLanes; ++l) {
      uint64_t w = in.lane_word[l] & kWordMask;
      int bit = 35 * l;
      for (int b = 0; b < 35; ++b, ++bit)
        if ((w >> b) & 1u) words[bit / 32] |= 1u << (bit % 32);
      if (in.lane_valid[l]) valid[l / 32] |= 1u << (l % 32);
    }
    for (int i = 0; i < kWords; ++i) top_->lane_data_i[i] = words[i];
    top_->lane_valid_i[0] = valid[0];
    top_->lane_valid_i[1] = valid[1];
    top_->lane_valid_i[2] = valid[2];
  }

  std::string seed_arg_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdut> top_;
  DutOut out_;
  bool finished_ = false;
};

}  // namespace

std::unique_ptr<Dut> make_dut(int argc, char** argv) { return std::make_unique<RtlDut>(argc, argv); }

}  // namespace tb
