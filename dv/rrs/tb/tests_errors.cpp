// ============================================================================
// tests_errors.cpp
// PHY, die and verdict errors of the sequencer
// ============================================================================

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;

uint32_t status_bit(int status) { return 1u << status; }

// Runs until the PHY takes a command byte of one die
void until_command(RrsEnv& env, int die, uint8_t byte, const std::string& what) {
  const size_t from = env.bench.phy.entries.size();
  env.run_until(
      [&]() {
        for (size_t index = from; index < env.bench.phy.entries.size(); ++index) {
          const PhyEntry& entry = env.bench.phy.entries[index];
          if (entry.kind == static_cast<int>(RYG_RRS_PHY_CMD) && entry.target == die &&
              static_cast<uint8_t>(entry.arg) == byte)
            return true;
        }
        return false;
      },
      100000, what);
}

// A second request on the die runs normally once the die is known again
void recover(RrsEnv& env, int die) {
  const RrsRequest after = env.request(die, kPtTlcMiddle, 48, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
}

void expect_irq(RrsEnv& env, uint32_t bit, const char* name) {
  const uint32_t value = env.read(RYG_RRS_IRQ_STATUS);
  env.expect((value & bit) != 0, format("IRQ_STATUS.%s clear, IRQ_STATUS %08X", name, value));
  env.write(RYG_RRS_IRQ_STATUS, bit);
}

// ----------------------------------------------------------------------------
// PHY timeout
// ----------------------------------------------------------------------------
TestRegistration timeout_entry("phy_timeout_entry", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.watchdog = 300;
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_PHY_TIMEOUT));
  const RrsRequest request = env.request(0, kPtMlcUpper, 64, 1);
  env.submit(request);
  until_command(env, 0, env.profile.feature_cmd, "the first level change");
  env.bench.phy.cmd_ready_probability = 0.0;
  env.run_until([&]() { return env.bench.phy_flush; }, 2000, "the watchdog flush");
  env.bench.phy.cmd_ready_probability = 1.0;
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_PHY_TIMEOUT);
  expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  recover(env, 0);
});

TestRegistration timeout_burst("phy_timeout_burst", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.watchdog = 200;
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_PHY_TIMEOUT));
  const RrsRequest request = env.request(1, kPtSlc, 200, 1);
  env.submit(request);
  until_command(env, 1, env.profile.column_cmd, "the data-out");
  env.bench.phy.stall_burst(static_cast<int>(env.bench.phy.bursts.size()), 50);
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_PHY_TIMEOUT);
  recover(env, 1);
});

// ----------------------------------------------------------------------------
// PHY length errors
// ----------------------------------------------------------------------------
void length_case(RrsEnv& env, LengthFault fault) {
  env.start();
  env.configure(Setup());
  env.bench.tolerate(status_bit(RYG_RRS_ST_PHY_LENGTH));
  const RrsRequest request = env.request(2, kPtTlcLower, 100, 1);
  env.submit(request);
  until_command(env, 2, env.profile.column_cmd, "the data-out");
  env.bench.phy.inject_length_fault(static_cast<int>(env.bench.phy.bursts.size()), fault, 40);
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_PHY_LENGTH);
  expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  recover(env, 2);
}

TestRegistration length_early("phy_length_early", [](RrsEnv& env) {
  length_case(env, LengthFault::kEarly);
});
TestRegistration length_late("phy_length_late", [](RrsEnv& env) {
  length_case(env, LengthFault::kLate);
});

// ----------------------------------------------------------------------------
// Die status
// ----------------------------------------------------------------------------
TestRegistration status_fail("status_fail", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.tolerate(status_bit(RYG_RRS_ST_STATUS_FAIL));
  env.bench.dies[3].fail_next_reads(1);
  const RrsRequest request = env.request(3, kPtSlc, 32, 2);
  const RrsRequest other = env.request(0, kPtSlc, 32, 1);
  env.submit(request);
  env.submit(other);
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_STATUS_FAIL);
  env.expect_completion(other, kOk, 1);
  expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  recover(env, 3);
});

TestRegistration die_timeout("die_timeout", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.poll_limit = 12;
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_DIE_TIMEOUT));
  const RrsRequest request = env.request(1, kPtMlcLower, 32, 1);
  env.submit(request);
  until_command(env, 1, env.profile.read_confirm, "the array read");
  env.bench.dies[1].set_rb_stuck(true);
  env.run_until([&]() { return env.bench.completion(request.tag) != nullptr; }, 20000,
                "the DIE_TIMEOUT completion");
  env.expect_completion(request, RYG_RRS_ST_DIE_TIMEOUT);
  expect_irq(env, RYG_RRS_IRQ_DIE_TIMEOUT, "DIE_TIMEOUT");
  env.bench.dies[1].set_rb_stuck(false);
  recover(env, 1);
});

// ----------------------------------------------------------------------------
// Verdicts
// ----------------------------------------------------------------------------
TestRegistration verdict_timeout("verdict_timeout", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.verdict_timeout = 600;
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_VERDICT_TIMEOUT));
  auto judge = env.bench.decoder.judge;
  env.bench.decoder.judge = [judge](const Delivery& delivery) {
    Judgement judgement = judge(delivery);
    judgement.latency = 1200;
    return judgement;
  };
  const RrsRequest request = env.request(0, kPtSlc, 32, 2);
  env.submit(request);
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_VERDICT_TIMEOUT);
  expect_irq(env, RYG_RRS_IRQ_VERDICT_TIMEOUT, "VERDICT_TIMEOUT");
  // The late verdict is dropped and counted
  expect_irq(env, RYG_RRS_IRQ_STRAY, "STRAY");
  env.expect(env.read(RYG_RRS_CNT_STRAY_VERDICTS) == 1, "CNT_STRAY_VERDICTS is not 1");
  env.bench.decoder.judge = judge;
  recover(env, 0);
});

TestRegistration stray("stray_verdicts_and_beats", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.decoder.inject_verdict(5, true, 0x1234, env.bench.cycle + 4);
  env.bench.decoder.inject_verdict(9, false, 0x0001, env.bench.cycle + 5);
  env.bench.run(40);
  env.bench.phy.send_stray_beats(3);
  env.bench.run(40);
  env.expect(env.read(RYG_RRS_CNT_STRAY_VERDICTS) == 2, "CNT_STRAY_VERDICTS is not 2");
  env.expect(env.read(RYG_RRS_CNT_STRAY_BEATS) == 3, "CNT_STRAY_BEATS is not 3");
  // irq follows IRQ_STATUS under IRQ_MASK
  env.write(RYG_RRS_IRQ_MASK, RYG_RRS_IRQ_STRAY_BEAT);
  env.bench.run(2);
  env.expect(env.bench.irq, "irq low with STRAY_BEAT set and unmasked");
  expect_irq(env, RYG_RRS_IRQ_STRAY, "STRAY");
  expect_irq(env, RYG_RRS_IRQ_STRAY_BEAT, "STRAY_BEAT");
  env.bench.run(2);
  env.expect(!env.bench.irq, "irq high with IRQ_STATUS clear");
  env.write(RYG_RRS_IRQ_MASK, 0);

  // A stray verdict while a delivery waits for its own does not complete it
  const RrsRequest request = env.request(2, kPtSlc, 64, 1);
  auto judge = env.bench.decoder.judge;
  env.bench.decoder.judge = [&env, judge](const Delivery& delivery) {
    Judgement judgement = judge(delivery);
    judgement.latency = 300;
    env.bench.decoder.inject_verdict((delivery.tag + 1) & 15, true, 0x7777,
                                     env.bench.cycle + 20);
    return judgement;
  };
  env.submit(request);
  env.drain();
  const RrsCompletion* got = env.expect_completion(request, kOk, 1);
  if (got) env.expect(got->info != 0x7777, "completion took the stray verdict's info");
});

}  // namespace
}  // namespace tb::rrs
