// ============================================================================
// tests_sweep.cpp
// SLC ascending sweeps at full rate
// ============================================================================

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

struct Sweep {
  int levels;
  int repeat;
  int pages;
  int beats;
  int start;
  int step;
  double gap_probability;
};

void run_sweep(TestEnv& env, const Sweep& sweep) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.bench.phy.gap_probability = sweep.gap_probability;

  ryg::Descriptor desc = env.descriptor();
  desc.levels = static_cast<uint32_t>(sweep.levels);
  desc.repeat = static_cast<uint32_t>(sweep.repeat);
  desc.pages = static_cast<uint32_t>(sweep.pages);
  desc.page_beats = static_cast<uint32_t>(sweep.beats);
  desc.start = sweep.start;
  desc.step = static_cast<uint32_t>(sweep.step);
  desc.row = 0xFFFFFE;
  desc.row_stride = 3;
  desc.read_records = true;
  desc.hist_dump = true;
  env.run(desc);

  // Counters after the job
  const uint32_t reads = static_cast<uint32_t>(sweep.levels * sweep.repeat * sweep.pages);
  env.sb.check_equal("CNT_PAGES", env.sb.read(RYG_CNT_PAGES), static_cast<uint32_t>(sweep.pages));
  env.sb.check_equal("CNT_READS", env.sb.read(RYG_CNT_READS), reads);
  env.sb.check_equal("CNT_STRAY", env.sb.read(RYG_CNT_STRAY), 0);
  env.sb.check_equal("CNT_STALL", env.sb.read(RYG_CNT_STALL), 0);
  std::printf("CNT_DOUT_HOLD %u\n", env.sb.read(RYG_CNT_DOUT_HOLD));
}

#define SWEEP_TEST(name, ...) \
  TestRegistration name##_registration(#name, [](TestEnv& env) { run_sweep(env, Sweep{__VA_ARGS__}); })

// Name: levels, repeats, pages, beats per page
SWEEP_TEST(slc_sweep_l1_r1_p1_b2324, 1, 1, 1, 2324, 0, 1, 0.0);
SWEEP_TEST(slc_sweep_l1_r3_p3_b2560, 1, 3, 3, 2560, -5, 1, 0.0);
SWEEP_TEST(slc_sweep_l2_r1_p3_b2324, 2, 1, 3, 2324, -10, 20, 0.0);
SWEEP_TEST(slc_sweep_l2_r3_p3_b2560, 2, 3, 3, 2560, -10, 20, 0.0);
SWEEP_TEST(slc_sweep_l256_r1_p1_b2324, 256, 1, 1, 2324, -128, 1, 0.0);
SWEEP_TEST(slc_sweep_l256_r1_p3_b2560, 256, 1, 3, 2560, -128, 1, 0.0);
SWEEP_TEST(slc_sweep_l256_r3_p1_b2324, 256, 3, 1, 2324, -128, 1, 0.0);
SWEEP_TEST(slc_sweep_l64_r2_p2_gaps, 64, 2, 2, 2324, -96, 3, 0.25);

}  // namespace
}  // namespace tb
