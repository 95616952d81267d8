// ============================================================================
// test_env.h
// Test context, registry and common job steps
// ============================================================================

#ifndef TEST_ENV_H
#define TEST_ENV_H

#include <cstdint>
#include <functional>
#include <map>
#include <string>

#include "bench.h"
#include "ryg_model.h"
#include "scoreboard.h"
#include "tb_rng.h"
#include "vendor_profile.h"

namespace tb {

struct TestEnv {
  TestEnv(Bench& bench_in, Scoreboard& scoreboard_in, uint64_t seed_in, const std::string& cases_in)
      : bench(bench_in), sb(scoreboard_in), seed(seed_in), cases(cases_in), rng(mix_seed(seed_in, 0x74657374)) {}

  Bench& bench;
  Scoreboard& sb;
  uint64_t seed;
  std::string cases;
  Rng rng;
  uint32_t next_job_id = 1;
  VendorProfile profile;
  int mode = 0;

  VendorProfile load_profile(const std::string& name) const;

  // rst_n low for a few cycles, then wait until the block is out of reset
  void reset_block(int low_cycles = 6);
  void start();
  // Dies and command tables for one vendor and cell mode
  void configure(const std::string& profile_name, int cell_mode, int rotate = 0);

  // A valid histogram descriptor with its own result area
  ryg::Descriptor descriptor();
  void write_class_maps(const ryg::Descriptor& desc);
  uint64_t result_area(uint32_t job_id) const { return 0x123400000000ull + 0x1000000ull * job_id; }
  uint64_t ref_area(uint32_t job_id) const { return 0x560000000000ull + 0x1000000ull * job_id; }

  // Push, finish and return the report
  JobReport run(const ryg::Descriptor& desc, const JobOptions& options = JobOptions());

  void expect(bool condition, const std::string& message) {
    if (!condition) sb.fail(message);
  }
  uint32_t status() { return sb.read(0x000C); }
  bool wait_idle(uint64_t limit);
};

using TestFunction = std::function<void(TestEnv&)>;
std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const std::string& name, TestFunction function) {
    test_registry()[name] = function;
  }
};

}  // namespace tb

#endif
