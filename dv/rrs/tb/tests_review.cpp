// ============================================================================
// tests_review.cpp
// Cases of the design review findings R1 to R7
// ============================================================================

#include <algorithm>

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;

// ----------------------------------------------------------------------------
// R1: a die left sensing by an abort or reset gets polls before any read
// ----------------------------------------------------------------------------
void unknown_die_case(RrsEnv& env, bool by_reset) {
  env.start();
  Setup setup;
  env.configure(setup);
  env.bench.tolerate(1u << RYG_RRS_ST_ABORTED);
  for (int level = 0; level < 15; ++level) env.set_tracked(2, level, 12);
  RrsRequest first = env.request(0, kPtTlcUpper, 64, 1);
  first.group = 2;
  env.submit(first);
  env.run_until([&]() { return env.bench.dies.reads.size() == 1; }, 100000, "the array read");
  const uint64_t read_at = env.bench.dies.reads[0].cycle;
  env.run_until([&]() { return env.bench.cycle >= read_at + 200; }, 1000, "200 cycles");
  env.expect(env.bench.dies[0].busy(), "die 0 no longer sensing at the abort");
  if (by_reset) {
    env.reset_block(3);
    env.configure(setup);
  } else {
    env.bench.abort();
  }

  // A different row at group 0 offsets: the die must be polled, fully
  // rewritten and read again, and its data-out must return the new row
  const RrsRequest second = env.request(0, kPtTlcUpper, 64, 1);
  env.submit(second);
  env.drain();
  env.expect_completion(second, kOk, 1);
  env.expect(env.bench.dies[0].ignored_cycles() == 0, "die 0 ignored bus cycles while busy");
  const ReadEvent& last = env.bench.dies.reads.back();
  env.expect(last.row == second.row, "last read of die 0 is not the new row");
  for (int level = 0; level < 7; ++level)
    env.expect(last.offsets[static_cast<size_t>(level_index(2, level))] ==
                   (level % 2 ? 0 : 0),
               format("level %d read at %d, expected 0", level,
                      last.offsets[static_cast<size_t>(level_index(2, level))]));
}

TestRegistration r1_abort("r1_unknown_die_after_abort",
                          [](RrsEnv& env) { unknown_die_case(env, false); });
TestRegistration r1_reset("r1_unknown_die_after_reset",
                          [](RrsEnv& env) { unknown_die_case(env, true); });

// ----------------------------------------------------------------------------
// R2: two contexts of one die, four level changes a read, verdicts landing
// during the other's level changes
// ----------------------------------------------------------------------------
TestRegistration r2("r2_two_contexts_one_die", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  for (int level = 0; level < 15; ++level) {
    env.set_tracked(7, level, -6);
    env.set_tracked(8, level, 5);
  }
  env.bench.decoder.latency_min = 2;
  env.bench.decoder.latency_max = 60;
  std::vector<RrsRequest> sent;
  for (int index = 0; index < 6; ++index) {
    RrsRequest request = env.request(0, kPtTlcUpper, 24, 4);
    request.group = index % 2 ? 8 : 7;
    sent.push_back(request);
    env.submit(request, {false, false, index % 3 == 0, true});
  }
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk);
  env.expect(env.bench.channel.violations == 0, "ownership violations on die 0");
});

// ----------------------------------------------------------------------------
// R3: more soft attempts than buffers, on one die and across dies
// ----------------------------------------------------------------------------
TestRegistration r3("r3_soft_buffer_deadlock", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.requests.gap_probability = 0.0;
  std::vector<RrsRequest> sent;
  for (int index = 0; index < 3; ++index) {
    sent.push_back(env.request(0, kPtMlcUpper, 48, 1 + index % 2, true));
    env.submit(sent.back(), {false, false, true});
  }
  for (int index = 0; index < 2; ++index) {
    sent.push_back(env.request(1, kPtMlcLower, 48, 1, true));
    env.submit(sent.back(), {false, index == 0});
  }
  env.drain(600000);
  for (const auto& request : sent)
    env.expect(env.bench.completion(request.tag) != nullptr,
               format("tag %d never completed", request.tag));
});

// ----------------------------------------------------------------------------
// R4: one delivery life for credits and tags
// ----------------------------------------------------------------------------
TestRegistration r4("r4_credit_tag_life", [](RrsEnv& env) {
  Setup setup;
  setup.slots = 1;
  env.start(setup);
  setup.watchdog = 200;
  setup.verdict_timeout = 500;
  env.configure(setup);
  env.bench.tolerate((1u << RYG_RRS_ST_PHY_TIMEOUT) | (1u << RYG_RRS_ST_VERDICT_TIMEOUT));

  // A data-out cut before its first beat returns its credit to the count
  const RrsRequest cut = env.request(0, kPtSlc, 64, 1);
  env.submit(cut);
  env.run_until(
      [&]() {
        const auto& entries = env.bench.phy.entries;
        return !entries.empty() && entries.back().kind == static_cast<int>(RYG_RRS_PHY_CMD) &&
               static_cast<uint8_t>(entries.back().arg) == env.profile.column_cmd;
      },
      100000, "the data-out");
  env.bench.phy.stall_burst(static_cast<int>(env.bench.phy.bursts.size()), 0);
  env.drain();
  env.expect_completion(cut, RYG_RRS_ST_PHY_TIMEOUT);
  env.expect(env.bench.decoder.deliveries.empty(), "a cut data-out sent a beat");

  // The single credit still serves, and a late verdict of a timed-out
  // request never completes the one that reuses its context
  auto judge = env.bench.decoder.judge;
  int seen = 0;
  env.bench.decoder.judge = [judge, &seen](const Delivery& delivery) {
    Judgement judgement = judge(delivery);
    if (seen++ == 0) {
      judgement.latency = 900;
      judgement.pass = true;
    }
    return judgement;
  };
  const RrsRequest slow = env.request(1, kPtSlc, 64, 1);
  env.submit(slow);
  env.run_until([&]() { return env.bench.completion(slow.tag) != nullptr; }, 100000,
                "the timed-out request");
  env.expect_completion(slow, RYG_RRS_ST_VERDICT_TIMEOUT);
  const RrsRequest next = env.request(1, kPtSlc, 64, 2);
  env.submit(next, {false, true});
  env.drain();
  env.expect_completion(next, kOk, 2);
  env.expect(env.read(RYG_RRS_CNT_STRAY_VERDICTS) == 1, "the late verdict was not counted");
  env.bench.decoder.judge = judge;

  // Reset in mid-delivery with one slot: the decoder drops the slot and
  // grants it again at link-up, and the credit count restarts from zero
  const RrsRequest long_one = env.request(2, kPtSlc, 640, 1);
  env.submit(long_one);
  env.run_until([&]() { return env.bench.decoder.delivery_open(); }, 100000, "a delivery");
  env.reset_block(2);
  env.configure(setup);
  const uint32_t credits = RYG_RRS_STATUS_CREDITS(env.status());
  env.expect(credits <= 1, format("STATUS.CREDITS %u after reset with one slot", credits));
  const RrsRequest after = env.request(2, kPtSlc, 64, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
});

// ----------------------------------------------------------------------------
// R5: soft reads at the clamps, with read noise that makes cells noisy
// ----------------------------------------------------------------------------
TestRegistration r5("r5_soft_clamps_noisy", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.soft_step = 2;
  env.configure(setup);
  for (int die = 0; die < 2; ++die) {
    Population noisy = Population::standard(1);
    noisy.read_noise_mv = 45.0;
    env.bench.dies[die].set_population(1, noisy);
  }
  for (int level = 0; level < 15; ++level) {
    env.set_tracked(9, level, level % 2 ? 63 : -64);
    env.set_retry(0, level, level % 2 ? 30 : -30);
  }
  RrsRequest high = env.request(0, kPtMlcUpper, 256, 1, true);
  high.group = 9;
  RrsRequest low = env.request(1, kPtMlcLower, 256, 1, true);
  low.group = 9;
  env.submit(high, {false, false});
  env.submit(low, {false, false});
  env.drain();
  env.expect_completion(high, RYG_RRS_ST_UNCORRECTABLE, 1);
  env.expect_completion(low, RYG_RRS_ST_UNCORRECTABLE, 1);

  // Seven distinct offsets a level, inside the range
  for (int die = 0; die < 2; ++die) {
    // Die 0 reads the upper page (levels 0 and 2), die 1 the lower (level 1)
    const int level = die == 0 ? 0 : 1;
    std::vector<int> offsets;
    for (const auto& read : env.bench.dies.reads)
      if (read.target == die)
        offsets.push_back(read.offsets[static_cast<size_t>(level_index(1, level))]);
    std::vector<int> soft(offsets.end() - std::min<size_t>(7, offsets.size()), offsets.end());
    std::sort(soft.begin(), soft.end());
    env.expect(std::adjacent_find(soft.begin(), soft.end()) == soft.end(),
               format("die %d soft offsets of MLC level %d repeat", die, level));
    for (int offset : soft)
      env.expect(offset >= env.profile.min_offset && offset <= env.profile.max_offset,
                 format("soft offset %d outside the range", offset));
  }
});

// ----------------------------------------------------------------------------
// R6: the history step is latched at acceptance
// ----------------------------------------------------------------------------
TestRegistration r6("r6_history_latched", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.history = true;
  env.configure(setup);
  RrsRequest fast = env.request(0, kPtSlc, 32, 4);
  fast.group = 6;
  RrsRequest slow = env.request(1, kPtSlc, 32, 4);
  slow.group = 6;
  env.bench.requests.gap_probability = 0.0;
  auto judge = env.bench.decoder.judge;
  env.bench.decoder.judge = [judge](const Delivery& delivery) {
    Judgement judgement = judge(delivery);
    judgement.latency = static_cast<int>(delivery.first_cycle % 7) * 40 + 5;
    return judgement;
  };
  env.submit(fast, {false, true});
  env.submit(slow, {false, false, true});
  env.drain();
  const RrsCompletion* first = env.expect_completion(fast, kOk, 2);
  const RrsCompletion* second = env.expect_completion(slow, kOk, 3);
  if (first) env.expect(first->step == 1, format("fast request passed at step %d", first->step));
  if (second)
    env.expect(second->step == 2, format("slow request passed at step %d", second->step));
  env.bench.decoder.judge = judge;
});

// ----------------------------------------------------------------------------
// R7: LLR table entries at the 16-bit limits
// ----------------------------------------------------------------------------
TestRegistration r7("r7_llr_saturation", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.set_llr_table(1, 3, 0, {32767, -32768, 32767, -32768, 32767, -32768, 32767, -32768});
  env.set_llr_table(2, 3, 15, {-32768, -32768, -32768, -32768, -32768, -32768, -32768, -32768});
  env.set_llr_table(3, 3, 11, {32767, 32767, 32767, 32767, 32767, 32767, 32767, 32767});
  std::vector<RrsRequest> sent;
  for (int table = 1; table < 4; ++table) {
    RrsRequest request = env.request(table, kPtTlcMiddle, 128, 1, true);
    request.llr_table = table;
    sent.push_back(request);
    env.submit(request, {false, true});
  }
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk, 1);
});

}  // namespace
}  // namespace tb::rrs
