#include <memory>

#include "dut.h"
#include "eul_model.h"

namespace tb {

namespace {

// a second model instance in place of the design, to run the harness while
// the RTL is incomplete; its comparisons check the harness plumbing only
class ModelDut : public Dut {
 public:
  void edge(const DutIn& in) override {
    if (!in.rst_n) out_ = DutOut(), beat_ = 0;
    bool beat = out_.tvalid && in.tready;

    eul::Pins p;
    p.rst_n = in.rst_n;
    p.strobe = in.strobe;
    p.orbit = in.orbit;
    p.resync = in.resync;
    p.daq_busy = in.daq_busy;
    p.lane_word = in.lane_word;
    p.lane_valid = in.lane_valid;
    model_.step(p);
    if (!in.rst_n) model_.records.clear(), model_.decisions.clear();

    if (beat) {
      ++beat_;
      if (out_.tlast) {
        model_.record_done();
        model_.records.pop_front();
        beat_ = 0;
      }
    }

    // every access completes one cycle after its setup phase and acts at the
    // setup edge, one cycle early, so time-varying read data can differ
    out_.pready = in.psel && !in.penable;
    out_.prdata = 0;
    out_.pslverr = false;
    if (out_.pready) {
      // CTRL actions and rate counter reads keep the timing of an access that completes at the next edge
      eul::ApbResp r = in.pwrite ? model_.apb_write(in.paddr, in.pwdata, in.pstrb, model_.cycle() + 1)
                                 : model_.apb_read(in.paddr, model_.cycle());
      out_.prdata = (r.err || in.pwrite) ? 0 : r.rdata;
      out_.pslverr = r.err;
    }

    out_.l1a_valid = out_.l1a_accept = false;
    out_.l1a_xnum = 0;
    out_.l1a_algo = 0;
    uint64_t next = model_.cycle() + 1;
    while (!model_.decisions.empty() && model_.decisions.front().cycle < next) model_.decisions.pop_front();
    if (!model_.decisions.empty() && model_.decisions.front().cycle == next) {
      const eul::Decision& d = model_.decisions.front();
      out_.l1a_valid = true;
      out_.l1a_accept = d.accept;
      out_.l1a_xnum = d.xnum;
      out_.l1a_algo = d.algo_post;
    }

    out_.tvalid = !model_.records.empty();
    out_.tdata = out_.tvalid ? model_.records.front().beat[beat_] : 0;
    out_.tlast = out_.tvalid && beat_ == eul::kRecordBeats - 1;
  }

  const DutOut& out() const override { return out_; }
  const char* kind() const override { return "model"; }
  ModelDut() { model_.read_next_cycle = true; }

 private:
  eul::Model model_;
  DutOut out_;
  int beat_ = 0;
};

}  // namespace

std::unique_ptr<Dut> make_dut(int, char**) { return std::make_unique<ModelDut>(); }

}  // namespace tb
