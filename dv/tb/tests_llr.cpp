// ============================================================================
// tests_llr.cpp
// Classified sweeps, valley, soft levels and LLR tables
// ============================================================================

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

struct Classified {
  const char* vendor;
  int mode;
  int level;
  uint32_t soft_step;
  uint32_t valley_width;
  uint32_t pages;
};

void classified(TestEnv& env, const Classified& setup) {
  env.start();
  env.configure(setup.vendor, setup.mode);

  ryg::Descriptor desc = env.descriptor();
  desc.level = static_cast<uint32_t>(setup.level);
  desc.classify = true;
  desc.llr = true;
  desc.hist_dump = true;
  desc.read_records = true;
  desc.pages = setup.pages;
  desc.page_beats = 2560;
  desc.soft_step = setup.soft_step;
  desc.valley_width = setup.valley_width;
  env.write_class_maps(desc);
  const JobReport report = env.run(desc);

  // Regions where one class or both are empty
  const ryg::LlrResult& llr = report.expected.llr;
  int one_empty = 0, both_empty = 0;
  for (int region = 0; region < ryg::kRegions; ++region) {
    const bool a_zero = (llr.zero_a >> region) & 1;
    const bool b_zero = (llr.zero_b >> region) & 1;
    both_empty += a_zero && b_zero;
    one_empty += a_zero != b_zero;
  }
  std::printf("valley %d, soft %d..%d, %d regions with one class empty, %d with both\n",
              llr.valley, llr.soft[0], llr.soft[6], one_empty, both_empty);
}

TestRegistration classify_mlc_wide("classify_mlc_wide", [](TestEnv& env) {
  classified(env, Classified{"vendor_a", RYG_MODE_MLC, 1, 40, 1, 1});
});
TestRegistration classify_mlc_fine("classify_mlc_fine", [](TestEnv& env) {
  classified(env, Classified{"vendor_a", RYG_MODE_MLC, 1, 6, 3, 2});
});
TestRegistration classify_tlc("classify_tlc", [](TestEnv& env) {
  classified(env, Classified{"vendor_b", RYG_MODE_TLC, 3, 5, 0, 1});
});
TestRegistration classify_slc("classify_slc", [](TestEnv& env) {
  classified(env, Classified{"vendor_a", RYG_MODE_SLC, 0, 24, 2, 1});
});

// ----------------------------------------------------------------------------
// DOUT hold cycles with a responsive slave
// ----------------------------------------------------------------------------
TestRegistration classify_dout_hold("classify_dout_hold", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_MLC);
  env.bench.mem.responsive();

  ryg::Descriptor desc = env.descriptor();
  desc.level = 2;
  desc.classify = true;
  desc.llr = true;
  desc.pages = 4;
  desc.page_beats = 2560;
  desc.levels = 32;
  desc.step = 8;
  desc.start = -128;
  desc.window = true;
  desc.window_start = 1000;
  desc.read_records = true;
  desc.hist_dump = true;
  env.write_class_maps(desc);
  env.sb.command(RYG_CMD_CLEAR_COUNTERS);
  env.sb.push(desc);

  // The first DOUT waits for the set clear and the first class map, so the
  // count starts over once it has been issued
  env.bench.run_until([&]() { return !env.bench.phy.bursts.empty(); }, 200000);
  const uint32_t first = env.sb.read(RYG_CNT_DOUT_HOLD);
  env.sb.command(RYG_CMD_CLEAR_COUNTERS);
  env.sb.finish();

  const uint32_t hold = env.sb.read(RYG_CNT_DOUT_HOLD);
  std::printf("figure first_dout_hold_cycles %u\n", first);
  std::printf("figure dout_hold_cycles %u (target 0)\n", hold);
  env.expect(hold == 0, format("CNT_DOUT_HOLD is %u with a responsive slave", hold));
});

}  // namespace
}  // namespace tb
