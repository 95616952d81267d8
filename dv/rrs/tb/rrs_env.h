// ============================================================================
// rrs_env.h
// Test context, registry and common steps
// ============================================================================

#ifndef RRS_ENV_H
#define RRS_ENV_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "rrs_bench.h"
#include "rrs_tables.h"
#include "tb_rng.h"
#include "vendor_profile.h"

namespace tb::rrs {

// Page types placed by configure()
enum PageTypeIndex {
  kPtSlc = 0,
  kPtMlcLower = 1,
  kPtMlcUpper = 2,
  kPtTlcLower = 3,
  kPtTlcMiddle = 4,
  kPtTlcUpper = 5,
  kPtQlc0 = 6,
  kPtQlc3 = 9,
  kPtEmpty = 15
};

struct Setup {
  std::string profile = "rrs_vendor_a";
  TableOptions tables;
  int die_last = 3;
  bool history = false;
  int retry_steps = 8;
  int restore_modes = 0x7;
  uint32_t watchdog = 1500;
  uint32_t poll_delay = 0;  // 0 takes three quarters of t_read
  uint32_t poll_interval = 24;
  uint32_t poll_limit = 60;
  uint32_t verdict_timeout = 20000;
  int hard_llr = 7;
  int slots = 4;
  int soft_step = 3;
  int llr_scale = 5;
  int status_ready = -1;  // status byte masks of the dies, -1 keeps the profile's
  int status_fail = -1;
};

struct RrsEnv {
  RrsEnv(RrsBench& bench_in, uint64_t seed_in, const std::string& cases_in)
      : bench(bench_in), seed(seed_in), cases(cases_in), rng(mix_seed(seed_in, 0x727273)) {}

  RrsBench& bench;
  uint64_t seed;
  std::string cases;
  Rng rng;
  Setup setup;
  VendorProfile profile;
  RrsTables tables;
  uint8_t next_tag = 1;
  uint32_t next_row = 0x000400;

  void reset_block(int low_cycles = 6);
  // Reset with the decoder's slot count of the setup, granted at link-up
  void start(const Setup& chosen = Setup());
  void configure(const Setup& chosen);

  // Register access, refused accesses counted as errors
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data);
  void set_tracked(int group, int level, int offset);
  void set_retry(int step, int level, int offset);
  void set_llr_table(int table, int soft_step, int scale, const std::array<int, 8>& values);

  // A valid request on its own row, tag and column
  RrsRequest request(int die, int page_type, int beats = 64, int hard_limit = 1,
                     bool soft = false);
  void submit(const RrsRequest& request, const std::vector<bool>& script = {},
              int threshold = -1) {
    bench.submit(request, script, threshold);
  }
  // Runs until every request has completed and the decoder owes nothing
  bool drain(uint64_t limit = 400000);
  const RrsCompletion* expect_completion(const RrsRequest& request, int status,
                                         int attempts = -1);
  bool wait_idle(uint64_t limit);
  uint32_t status();

  void expect(bool condition, const std::string& message) {
    if (!condition) bench.errors.add("test", message);
  }

  // Runs until the predicate holds, failing the test when it never does
  void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  // CMD.RESTORE, then runs until IRQ_STATUS.RESTORE_DONE, polled every 32 cycles
  void restore(uint64_t limit);
};

using TestFunction = std::function<void(RrsEnv&)>;
std::map<std::string, TestFunction>& test_registry();

struct TestRegistration {
  TestRegistration(const std::string& name, TestFunction function) {
    test_registry()[name] = function;
  }
};

}  // namespace tb::rrs

#endif
