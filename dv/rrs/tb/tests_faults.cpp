// ============================================================================
// tests_faults.cpp
// Random streams with PHY faults, die failures and aborts
// ============================================================================

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

// A random stream where bursts break the length rule or stall, array reads
// fail, dies stay busy and aborts land at random. Every request must still
// complete once, with a status its state allows.
void fault_stream(RrsEnv& env, bool aborts) {
  Setup setup;
  setup.slots = static_cast<int>(env.rng.range(1, 6));
  setup.watchdog = 300;
  setup.poll_limit = 20;
  setup.verdict_timeout = 3000;
  env.start(setup);
  env.configure(setup);
  env.bench.tolerate((1u << RYG_RRS_ST_PHY_TIMEOUT) | (1u << RYG_RRS_ST_PHY_LENGTH) |
                     (1u << RYG_RRS_ST_STATUS_FAIL) | (1u << RYG_RRS_ST_DIE_TIMEOUT) |
                     (1u << RYG_RRS_ST_VERDICT_TIMEOUT) | (1u << RYG_RRS_ST_ABORTED));
  env.bench.requests.gap_probability = 0.3;
  env.bench.completions.ready_probability = 0.6;

  for (int index = 0; index < 36; ++index) {
    const bool soft = env.rng.chance(0.3);
    RrsRequest request =
        env.request(static_cast<int>(env.rng.range(0, 3)),
                    static_cast<int>(env.rng.range(kPtSlc, kPtTlcUpper)),
                    static_cast<int>(env.rng.range(1, 160)),
                    static_cast<int>(env.rng.range(1, 3)), soft);
    std::vector<bool> script;
    for (int attempt = 0; attempt < 4; ++attempt) script.push_back(env.rng.chance(0.5));
    env.submit(request, script);
  }

  int stuck_die = -1;
  uint64_t stuck_until = 0;
  while (!env.bench.all_done()) {
    env.bench.run(static_cast<uint64_t>(env.rng.range(100, 900)));
    const int burst = static_cast<int>(env.bench.phy.bursts.size()) +
                      static_cast<int>(env.rng.range(1, 4));
    const double draw = env.rng.uniform();
    if (draw < 0.15) {
      // A late last flag breaks a burst of any length, a poll's included
      env.bench.phy.inject_length_fault(burst, LengthFault::kLate);
    } else if (draw < 0.25) {
      env.bench.phy.stall_burst(burst, 0);
    } else if (draw < 0.35) {
      env.bench.dies[static_cast<int>(env.rng.range(0, 3))].fail_next_reads(1);
    } else if (draw < 0.40 && stuck_die < 0) {
      stuck_die = static_cast<int>(env.rng.range(0, 3));
      stuck_until = env.bench.cycle + 2000;
      env.bench.dies[stuck_die].set_rb_stuck(true);
    } else if (draw < 0.48 && aborts) {
      env.bench.abort();
    }
    if (stuck_die >= 0 && env.bench.cycle > stuck_until) {
      env.bench.dies[stuck_die].set_rb_stuck(false);
      stuck_die = -1;
    }
    if (env.bench.cycle > 2000000) throw TestAbort("fault stream did not drain");
  }
  if (stuck_die >= 0) env.bench.dies[stuck_die].set_rb_stuck(false);
  env.drain();
}

TestRegistration faults("random_stream_faults",
                        [](RrsEnv& env) { fault_stream(env, false); });
TestRegistration aborts("random_stream_faults_aborts",
                        [](RrsEnv& env) { fault_stream(env, true); });

}  // namespace
}  // namespace tb::rrs
