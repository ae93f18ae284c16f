#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "env.h"

#if VM_COVERAGE
#include <filesystem>

#include "verilated_cov.h"
#endif

using namespace tb;

namespace {

bool plusarg(int argc, char** argv, const char* name, std::string& value) {
  size_t len = std::strlen(name);
  for (int i = 1; i < argc; ++i)
    if (argv[i][0] == '+' && !std::strncmp(argv[i] + 1, name, len)) {
      const char* rest = argv[i] + 1 + len;
      if (*rest == '=') {
        value = rest + 1;
        return true;
      }
      if (*rest == 0) {
        value.clear();
        return true;
      }
    }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  std::string value;
  if (plusarg(argc, argv, "list", value)) {
    for (auto& t : tests()) std::printf("%s\n", t.name);
    return 0;
  }
  if (!plusarg(argc, argv, "test", opt.test)) {
    std::fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+verbose] [+list]\n", argv[0]);
    return 2;
  }
  if (plusarg(argc, argv, "seed", value)) opt.seed = std::strtoull(value.c_str(), nullptr, 0);
  opt.verbose = plusarg(argc, argv, "verbose", value);
  if (plusarg(argc, argv, "tb_corrupt", value)) opt.corrupt = value;

  const TestCase* test = nullptr;
  for (auto& t : tests())
    if (opt.test == t.name) test = &t;
  if (!test) {
    std::printf("FAIL %s/%" PRIu64 ": no such test\n", opt.test.c_str(), opt.seed);
    return 1;
  }
  if (!frame_self_test()) {
    std::printf("FAIL %s/%" PRIu64 ": frame builder self test (CRC of 123456789 or field placement)\n",
                opt.test.c_str(), opt.seed);
    return 1;
  }

  std::string reason;
  int errors = 0;
  uint64_t cycles = 0, decisions = 0, records = 0, checked = 0, first_assertion = 0;
  int assertions = 0;
  std::string dut_kind;
  try {
    Env env(opt, make_dut(argc, argv));
    dut_kind = env.dut().kind();
    try {
      test->fn(env);
    } catch (const Failure& f) {
      reason = f.what();
    }
    errors = env.errors();
    cycles = env.now();
    decisions = env.decisions.size();
    records = env.records.size();
    checked = env.local_max_checked;
    assertions = env.assertion_failures();
    first_assertion = env.first_assertion();
#if VM_COVERAGE
    // one file per run beside the binary, because runs go in parallel and the
    // counts live in the design's context, which goes with the environment
    std::filesystem::path dir = std::filesystem::path(argv[0]).parent_path() / "dat";
    std::filesystem::create_directories(dir);
    VerilatedCov::write((dir / (opt.test + "." + std::to_string(opt.seed) + ".dat")).string());
#endif
  } catch (const std::exception& e) {
    reason = std::string("exception: ") + e.what();
  }

  bool pass = reason.empty() && errors == 0 && assertions == 0;
  if (assertions && reason.empty())
    reason = std::to_string(assertions) + " assertion failures in the design, the first at cycle " +
             std::to_string(first_assertion);
  std::printf("%s %s/%" PRIu64 " dut=%s cycles=%" PRIu64 " decisions=%" PRIu64 " records=%" PRIu64
              " crossings_checked=%" PRIu64 " mismatches=%d assertions=%d%s%s\n",
              pass ? "PASS" : "FAIL", opt.test.c_str(), opt.seed, dut_kind.c_str(), cycles, decisions, records, checked,
              errors, assertions, reason.empty() ? "" : " reason=", reason.c_str());
  return pass ? 0 : 1;
}
