// ============================================================================
// tests_basic.cpp
// Hard, retry, soft and history tests of the sequencer
// ============================================================================

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;
constexpr int kUncorrectable = RYG_RRS_ST_UNCORRECTABLE;

// Applied offset of level l of a mode in the latest read of a die and row
int applied(RrsEnv& env, int die, uint32_t row, int mode, int level) {
  for (auto read = env.bench.dies.reads.rbegin(); read != env.bench.dies.reads.rend(); ++read)
    if (read->target == die && read->row == row)
      return read->offsets[static_cast<size_t>(level_index(mode, level))];
  env.expect(false, format("no array read of die %d row %06X", die, row));
  return 0;
}

int reads_of(RrsEnv& env, int die, uint32_t row) {
  int count = 0;
  for (const auto& read : env.bench.dies.reads) count += read.target == die && read.row == row;
  return count;
}

// Counters against what the bench saw at the ports since reset
void check_counters(RrsEnv& env, uint32_t retries, uint32_t soft) {
  const struct {
    const char* name;
    uint32_t address;
    uint64_t expected;
  } counters[] = {
      {"CNT_ACCEPTED", RYG_RRS_CNT_ACCEPTED, env.bench.tracked.size()},
      {"CNT_COMPLETED", RYG_RRS_CNT_COMPLETED, env.bench.completions.taken.size()},
      {"CNT_ARRAY_READS", RYG_RRS_CNT_ARRAY_READS, env.bench.dies.reads.size()},
      {"CNT_POLLS", RYG_RRS_CNT_POLLS, env.bench.channel.polls},
      {"CNT_RETRIES", RYG_RRS_CNT_RETRIES, retries},
      {"CNT_SOFT", RYG_RRS_CNT_SOFT, soft},
      {"CNT_DELIVERIES", RYG_RRS_CNT_DELIVERIES, env.bench.decoder.deliveries.size()},
      {"CNT_STRAY_VERDICTS", RYG_RRS_CNT_STRAY_VERDICTS, 0},
      {"CNT_STRAY_BEATS", RYG_RRS_CNT_STRAY_BEATS, 0},
  };
  for (const auto& counter : counters) {
    const uint32_t value = env.read(counter.address);
    env.expect(value == counter.expected,
               format("%s reads %u, expected %llu", counter.name, value,
                      static_cast<unsigned long long>(counter.expected)));
  }
  env.write(RYG_RRS_CMD, RYG_RRS_CMD_CLEAR_COUNTERS);
  env.expect(env.read(RYG_RRS_CNT_ARRAY_READS) == 0, "CLEAR_COUNTERS left CNT_ARRAY_READS");
}

// ----------------------------------------------------------------------------
// Hard pass
// ----------------------------------------------------------------------------
TestRegistration hard_pass("hard_pass", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  const RrsRequest request = env.request(0, kPtSlc, 64, 1);
  env.submit(request);
  env.drain();
  env.expect_completion(request, kOk, 1);
  env.expect(reads_of(env, 0, request.row) == 1, "one array read expected");
  check_counters(env, 0, 0);

  // Idle status: every credit back in the count, no tag reserved
  const uint32_t status = env.status();
  env.expect(RYG_RRS_STATUS_CREDITS(status) == static_cast<uint32_t>(env.setup.slots) &&
                 RYG_RRS_STATUS_RUNNING(status) == 0 && !(status & RYG_RRS_STATUS_BUSY),
             format("idle STATUS %08X", status));
  env.expect(RYG_RRS_TAGS_RESERVED(env.read(RYG_RRS_TAGS)) == 0, "tags reserved at idle");
});

// Polls by 70h alone, and a status byte with two ready bits and fail in bit 1
TestRegistration status_bits("hard_pass_status_70h_masks", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.tables.status_with_row = false;
  setup.status_ready = 0x60;
  setup.status_fail = 0x02;
  env.configure(setup);
  env.bench.tolerate(1u << RYG_RRS_ST_STATUS_FAIL);
  const RrsRequest request = env.request(3, kPtTlcLower, 64, 2);
  env.submit(request, {false, true});
  env.drain();
  env.expect_completion(request, kOk, 2);
  env.bench.dies[3].fail_next_reads(1);
  const RrsRequest failing = env.request(3, kPtTlcLower, 64, 1);
  env.submit(failing);
  env.drain();
  env.expect_completion(failing, RYG_RRS_ST_STATUS_FAIL);
});

TestRegistration hard_pages("hard_pass_all_pages", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  std::vector<RrsRequest> sent;
  for (int type = kPtSlc; type <= kPtTlcUpper; ++type) {
    sent.push_back(env.request(type % 4, type, 96, 1));
    env.submit(sent.back());
  }
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk, 1);
});

// ----------------------------------------------------------------------------
// Retries
// ----------------------------------------------------------------------------
// Group 1 tracks every level 25 codes high. Step 1 brings it to 15 high and
// step 2 to 0, so the third attempt is the first whose errors are few.
TestRegistration retry_steps("retry_steps", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  for (int level = 0; level < 15; ++level) {
    env.set_tracked(1, level, 25);
    env.set_retry(1, level, -10);
    env.set_retry(2, level, -25);
  }
  RrsRequest request = env.request(1, kPtTlcUpper, 128, 6);
  request.group = 1;
  env.submit(request);
  env.drain();
  const RrsCompletion* got = env.expect_completion(request, kOk, 3);
  if (got) env.expect(got->step == 2, format("passing step %d, expected 2", got->step));
  env.expect(applied(env, 1, request.row, 2, 0) == 0, "last read not at offset 0");
  env.expect(reads_of(env, 1, request.row) == 3, "three array reads expected");
  check_counters(env, 2, 0);
});

// History 6 of 8 steps and five attempts: steps 6, 7, 0, 1, 2
TestRegistration retry_wrap("retry_wrap", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.retry_steps = 8;
  env.configure(setup);
  env.write(RYG_RRS_HISTORY(2), 6);
  RrsRequest request = env.request(0, kPtMlcUpper, 64, 5);
  request.group = 2;
  env.submit(request, {false, false, false, false, true});
  env.drain();
  const RrsCompletion* got = env.expect_completion(request, kOk, 5);
  if (got) env.expect(got->step == 2, format("passing step %d, expected 2", got->step));
});

TestRegistration uncorrectable("hard_uncorrectable", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  const RrsRequest request = env.request(2, kPtMlcLower, 64, 3);
  env.submit(request, {false, false, false});
  env.drain();
  env.expect_completion(request, kUncorrectable, 3);
});

// ----------------------------------------------------------------------------
// Soft attempts
// ----------------------------------------------------------------------------
TestRegistration soft_pass("soft_pass", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  const RrsRequest request = env.request(0, kPtTlcMiddle, 80, 2, true);
  env.submit(request, {false, false, true});
  env.drain();
  const RrsCompletion* got = env.expect_completion(request, kOk, 2);
  if (got) env.expect(got->soft_started, "soft_started clear");
  env.expect(reads_of(env, 0, request.row) == 2 + 7, "two hard and seven soft reads expected");
  check_counters(env, 1, 1);
});

TestRegistration soft_fail("soft_fail", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  const RrsRequest request = env.request(3, kPtSlc, 48, 1, true);
  env.submit(request, {false, false});
  env.drain();
  const RrsCompletion* got = env.expect_completion(request, kUncorrectable, 1);
  if (got) env.expect(got->soft_started, "soft_started clear");
});

// Soft only: hard_limit 0 goes straight to the soft attempt
TestRegistration soft_only("soft_only", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  const RrsRequest request = env.request(1, kPtMlcUpper, 32, 0, true);
  env.submit(request, {true});
  env.drain();
  env.expect_completion(request, kOk, 0);
  env.expect(reads_of(env, 1, request.row) == 7, "seven soft reads expected");
});

// ----------------------------------------------------------------------------
// History
// ----------------------------------------------------------------------------
void history_case(RrsEnv& env, bool enabled) {
  env.start();
  Setup setup;
  setup.history = enabled;
  env.configure(setup);
  RrsRequest first = env.request(0, kPtSlc, 32, 4);
  first.group = 3;
  env.submit(first, {false, false, true});
  env.drain();
  env.expect_completion(first, kOk, 3);
  const uint32_t history = env.read(RYG_RRS_HISTORY(3));
  env.expect(history == (enabled ? 2u : 0u), format("HISTORY(3) reads %u", history));

  // The next request of the group starts from the history step
  RrsRequest second = env.request(1, kPtSlc, 32, 1);
  second.group = 3;
  env.submit(second, {true});
  env.drain();
  const RrsCompletion* got = env.expect_completion(second, kOk, 1);
  if (got) env.expect(got->step == (enabled ? 2 : 0), format("second request step %d", got->step));
}

TestRegistration history_on("history_on", [](RrsEnv& env) { history_case(env, true); });
TestRegistration history_off("history_off", [](RrsEnv& env) { history_case(env, false); });

}  // namespace
}  // namespace tb::rrs
