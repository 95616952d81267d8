// ============================================================================
// tests_random.cpp
// Random request streams of the sequencer
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;
constexpr int kAborted = RYG_RRS_ST_ABORTED;
constexpr int kPhyTimeout = RYG_RRS_ST_PHY_TIMEOUT;
constexpr int kPhyLength = RYG_RRS_ST_PHY_LENGTH;
constexpr int kStatusFail = RYG_RRS_ST_STATUS_FAIL;

// A verdict this close to the abort may already have posted its completion
constexpr uint64_t kPostWindow = 16;
// bench.abort() returns this many cycles after the abort edge
constexpr uint64_t kAbortReturn = 65;
constexpr uint64_t kPhaseLimit = 30000;
constexpr uint64_t kDrainLimit = 900000;

// ============================================================================
// Stream plan
// ============================================================================
struct StreamPlan {
  Setup setup;
  int page_types = 6;
  std::array<std::array<int, 15>, 16> tracked{};
  std::array<std::array<int, 15>, 32> retry{};
  std::array<int, 16> history{};
  std::array<int, 4> soft_step{};
  std::array<int, 4> scale{};
  std::array<std::array<int, 8>, 4> llr{};

  // Traffic
  double cmd_ready = 1.0;
  double beat_gap = 0.0;
  int dout_latency = 1;
  double request_gap = 0.3;
  double cmp_ready = 0.7;
  int latency_min = 3;
  int latency_max = 24;
  int credit_delay = 3;
  double pass_chance = 0.4;
};

int any_offset(Rng& rng, int low, int high) {
  const double draw = rng.uniform();
  if (draw < 0.08) return rng.chance(0.5) ? -128 : 127;
  if (draw < 0.18) return static_cast<int>(rng.range(-128, 127));
  if (draw < 0.30) return static_cast<int>(rng.range(low - 3, low + 6));
  if (draw < 0.42) return static_cast<int>(rng.range(high - 6, high + 3));
  return static_cast<int>(rng.range(-12, 12));
}

int llr_value(Rng& rng) {
  const double draw = rng.uniform();
  if (draw < 0.08) return 32767;
  if (draw < 0.16) return -32768;
  if (draw < 0.22) return 0;
  return static_cast<int>(rng.range(-9000, 9000));
}

StreamPlan draw_plan(RrsEnv& env) {
  Rng& rng = env.rng;
  StreamPlan plan;
  Setup& setup = plan.setup;

  // Vendor and tables
  if (rng.chance(0.4)) {
    setup.profile = "rrs_vendor_q";
    setup.tables.modes = 0xF;
    plan.page_types = 10;
  }
  const int low = setup.profile == "rrs_vendor_q" ? -60 : -64;
  const int high = setup.profile == "rrs_vendor_q" ? 60 : 63;
  setup.tables.status_with_row = rng.chance(0.7);
  setup.tables.dout_wait = static_cast<int>(rng.range(1, 8));
  setup.tables.rotate = rng.chance(0.5) ? static_cast<int>(rng.range(0, 127)) : 0;
  const int narrow = static_cast<int>(rng.range(0, 3));
  for (int index = 0; index < narrow; ++index) {
    const int entry = static_cast<int>(rng.range(0, setup.tables.modes == 0xF ? 25 : 10));
    const int width = static_cast<int>(rng.range(2, 40));
    const int first = static_cast<int>(rng.range(low, high - width));
    setup.tables.ranges[entry] = {first, first + width};
  }

  // Configuration
  setup.die_last = 3;
  setup.history = rng.chance(0.5);
  setup.retry_steps = rng.chance(0.15) ? 32 : static_cast<int>(rng.range(1, 12));
  setup.slots = static_cast<int>(rng.range(1, 8));
  setup.poll_interval = static_cast<uint32_t>(rng.range(8, 48));
  setup.poll_delay = rng.chance(0.5) ? 0 : static_cast<uint32_t>(rng.range(1, 280));
  setup.poll_limit = rng.chance(0.2) ? 0 : 200;
  setup.hard_llr = rng.chance(0.05) ? 0 : static_cast<int>(rng.range(1, 15));

  // Level tables
  for (auto& group : plan.tracked)
    for (auto& offset : group) offset = any_offset(rng, low, high);
  for (int step = 0; step < 32; ++step)
    for (int level = 0; level < 15; ++level)
      plan.retry[static_cast<size_t>(step)][static_cast<size_t>(level)] =
          step == 0 && rng.chance(0.7) ? 0 : any_offset(rng, low / 2, high / 2);
  for (auto& step : plan.history) step = static_cast<int>(rng.range(0, 31));

  // LLR tables, one of them sometimes without a soft step
  const int stepless = rng.chance(0.15) ? static_cast<int>(rng.range(0, 3)) : -1;
  for (int table = 0; table < 4; ++table) {
    const int64_t step = rng.chance(0.15) ? rng.range(13, 24) : rng.range(1, 10);
    plan.soft_step[static_cast<size_t>(table)] = table == stepless ? 0 : static_cast<int>(step);
    plan.scale[static_cast<size_t>(table)] = static_cast<int>(rng.range(0, 15));
    for (auto& value : plan.llr[static_cast<size_t>(table)]) value = llr_value(rng);
  }

  // Traffic
  plan.cmd_ready = rng.chance(0.4) ? 1.0 : 0.3 + 0.7 * rng.uniform();
  plan.beat_gap = rng.chance(0.4) ? 0.0 : 0.3 * rng.uniform();
  plan.dout_latency = static_cast<int>(rng.range(1, 5));
  plan.request_gap = 0.9 * rng.uniform();
  plan.cmp_ready = 0.1 + 0.9 * rng.uniform();
  plan.latency_min = static_cast<int>(rng.range(0, 20));
  plan.latency_max = plan.latency_min + static_cast<int>(rng.range(0, 300));
  plan.credit_delay = static_cast<int>(rng.range(0, 10));
  plan.pass_chance = 0.2 + 0.4 * rng.uniform();
  return plan;
}

// Tables are zero after a reset, so this runs again after every one
void program(RrsEnv& env, const StreamPlan& plan) {
  env.configure(plan.setup);
  for (size_t group = 0; group < 16; ++group)
    for (size_t level = 0; level < 15; ++level)
      env.set_tracked(static_cast<int>(group), static_cast<int>(level), plan.tracked[group][level]);
  for (size_t step = 0; step < static_cast<size_t>(plan.setup.retry_steps); ++step)
    for (size_t level = 0; level < 15; ++level)
      env.set_retry(static_cast<int>(step), static_cast<int>(level), plan.retry[step][level]);
  for (size_t group = 0; group < 16; ++group)
    env.write(RYG_RRS_HISTORY(group), RYG_RRS_HISTORY_STEP(plan.history[group]));
  for (size_t table = 0; table < 4; ++table)
    env.set_llr_table(static_cast<int>(table), plan.soft_step[table], plan.scale[table],
                      plan.llr[table]);
}

void apply_traffic(RrsEnv& env, const StreamPlan& plan) {
  RrsBench& bench = env.bench;
  bench.phy.cmd_ready_probability = plan.cmd_ready;
  bench.phy.gap_probability = plan.beat_gap;
  bench.phy.dout_latency = plan.dout_latency;
  bench.requests.gap_probability = plan.request_gap;
  bench.completions.ready_probability = plan.cmp_ready;
  bench.decoder.latency_min = plan.latency_min;
  bench.decoder.latency_max = plan.latency_max;
  bench.decoder.credit_delay_max = plan.credit_delay;
}

void start_stream(RrsEnv& env, const StreamPlan& plan) {
  std::printf("note profile %s, %d slots, %d retry steps, history %s, templates from %d\n",
              plan.setup.profile.c_str(), plan.setup.slots, plan.setup.retry_steps,
              plan.setup.history ? "on" : "off", plan.setup.tables.rotate);
  env.start(plan.setup);
  program(env, plan);
  apply_traffic(env, plan);
}

// ============================================================================
// Requests
// ============================================================================
int draw_beats(Rng& rng) {
  const double draw = rng.uniform();
  if (draw < 0.07) return 1;
  if (draw < 0.13) return 2;
  if (draw < 0.18) return 639;
  if (draw < 0.23) return 640;
  if (draw < 0.33) return static_cast<int>(rng.range(201, 638));
  return static_cast<int>(rng.range(3, 200));
}

// Verdicts by script, by error threshold, or a script that runs out into a
// threshold, so hard passes, retries, soft passes and failures all occur
void submit_one(RrsEnv& env, const StreamPlan& plan) {
  Rng& rng = env.rng;
  const int die = static_cast<int>(rng.range(0, 3));
  int type = static_cast<int>(rng.range(0, plan.page_types - 1));
  if (rng.chance(0.03)) type = kPtEmpty;
  const int beats = draw_beats(rng);
  const int hard_limit = static_cast<int>(rng.range(0, 5));
  const bool soft = hard_limit == 0 ? rng.chance(0.85) : rng.chance(0.5);
  RrsRequest request = env.request(die, type, beats, hard_limit, soft);
  request.group = static_cast<int>(rng.range(0, 15));
  request.llr_table = static_cast<int>(rng.range(0, 3));

  std::vector<bool> script;
  int threshold = -1;
  const double rule = rng.uniform();
  int scripted = hard_limit + 1;
  if (rule >= 0.4) scripted = rule < 0.65 ? static_cast<int>(rng.range(0, hard_limit)) : 0;
  for (int verdict = 0; verdict < scripted; ++verdict)
    script.push_back(rng.chance(plan.pass_chance));
  if (scripted <= hard_limit) {
    const int cells = beats * 64;
    const int pick = static_cast<int>(rng.range(0, 3));
    threshold = pick == 0 ? 0 : pick == 1 ? -1 : pick == 2 ? cells / 20 : cells;
  }
  env.submit(request, script, threshold);
}

void submit_batch(RrsEnv& env, const StreamPlan& plan, int count) {
  for (int index = 0; index < count; ++index) submit_one(env, plan);
}

// ============================================================================
// Verdict outcomes seen at the ports
// ============================================================================
// Records when each request's last verdict arrived, from the bench's own
// judgement of every delivery, so an abort check can tell a request that was
// still running from one whose completion was already posted
struct Outcomes {
  explicit Outcomes(RrsEnv& env_in) : env(env_in) {
    auto judge = env.bench.decoder.judge;
    env.bench.decoder.judge = [this, judge](const Delivery& delivery) {
      std::vector<int> before;
      before.reserve(env.bench.tracked.size());
      for (const auto& host : env.bench.tracked) before.push_back(host.verdicts);
      const Judgement judgement = judge(delivery);
      judged.erase(delivery.tag);
      for (size_t index = 0; index < before.size(); ++index)
        if (env.bench.tracked[index].verdicts != before[index])
          judged[delivery.tag] = {static_cast<int>(index), before[index], judgement.pass};
      return judgement;
    };
    auto on_verdict = env.bench.decoder.on_verdict;
    env.bench.decoder.on_verdict = [this, on_verdict](uint64_t at, int tag, bool pass,
                                                      uint16_t info) {
      if (on_verdict) on_verdict(at, tag, pass, info);
      auto found = judged.find(tag);
      if (found == judged.end()) return;
      const Judged record = found->second;
      judged.erase(found);
      const HostRequest& host = env.bench.tracked[static_cast<size_t>(record.host)];
      const RrsRequest& request = host.request;
      const bool soft_runs = request.soft_enable && !latch(env.bench.config, request).soft_range;
      const bool last = record.pass || record.number >= request.hard_limit ||
                        (record.number + 1 == request.hard_limit && !soft_runs);
      if (last) final_cycle[record.host] = at;
    };
  }

  // Final cycle of a request, or 0 while it may still be running
  uint64_t final_at(int host) {
    auto found = final_cycle.find(host);
    if (found != final_cycle.end()) return found->second;
    const HostRequest& request = env.bench.tracked[static_cast<size_t>(host)];
    if (request.accepted == 0) return 0;
    const Latched latched = latch(env.bench.config, request.request);
    if (!request.valid || (request.request.hard_limit == 0 && latched.soft_range))
      return request.accepted;
    return 0;
  }

  struct Judged {
    int host = 0;
    int number = 0;
    bool pass = false;
  };
  RrsEnv& env;
  std::map<int, Judged> judged;
  std::map<int, uint64_t> final_cycle;
};

// ============================================================================
// Phases of the channel
// ============================================================================
enum class Phase {
  kLevelChange,
  kArrayRead,
  kSensing,
  kPoll,
  kHardDelivery,
  kSoftRead,
  kSoftDelivery,
  kAwaitingVerdict,
  kIdle
};
constexpr int kPhases = 9;

const char* phase_name(Phase phase) {
  static const char* const kNames[] = {"level_change",  "array_read",    "sensing",
                                       "poll",          "hard_delivery", "soft_read",
                                       "soft_delivery", "awaiting_verdict", "idle"};
  return kNames[static_cast<int>(phase)];
}

bool last_command_is(RrsEnv& env, uint8_t byte) {
  const auto& entries = env.bench.phy.entries;
  if (entries.empty()) return false;
  const PhyEntry& entry = entries.back();
  return entry.kind == static_cast<int>(RYG_RRS_PHY_CMD) &&
         static_cast<uint8_t>(entry.arg) == byte && entry.cycle + 3 >= env.bench.cycle;
}

const HostRequest* burst_owner(RrsEnv& env) {
  if (env.bench.phy.bursts.empty()) return nullptr;
  const PhyBurst& burst = env.bench.phy.bursts.back();
  for (const auto& host : env.bench.tracked)
    if (!host.ended && host.accepted != 0 && host.request.die == burst.target &&
        host.request.row == burst.row)
      return &host;
  return nullptr;
}

bool in_phase(RrsEnv& env, Phase phase) {
  RrsBench& bench = env.bench;
  const bool data_burst = bench.phy.in_dout() && !bench.phy.bursts.back().status;
  switch (phase) {
    case Phase::kLevelChange:
      return last_command_is(env, env.profile.feature_cmd);
    case Phase::kArrayRead:
      return last_command_is(env, env.profile.read_cmd);
    case Phase::kSensing:
      for (int die = 0; die < 4; ++die) {
        const int read = bench.dies[die].last_read();
        if (bench.dies[die].busy() && read >= 0 &&
            bench.cycle > bench.dies.reads[static_cast<size_t>(read)].cycle + 60)
          return true;
      }
      return false;
    case Phase::kPoll:
      return last_command_is(env, env.profile.status_row_cmd) ||
             last_command_is(env, env.profile.status_cmd);
    case Phase::kHardDelivery: {
      const HostRequest* owner = burst_owner(env);
      return data_burst && bench.decoder.delivery_open() && owner &&
             owner->verdicts < owner->request.hard_limit;
    }
    case Phase::kSoftRead:
      return data_burst && !bench.decoder.delivery_open() && bench.phy.burst_beats_sent() > 8;
    case Phase::kSoftDelivery: {
      const HostRequest* owner = burst_owner(env);
      return data_burst && bench.decoder.delivery_open() && owner &&
             owner->request.soft_enable && owner->verdicts >= owner->request.hard_limit;
    }
    case Phase::kAwaitingVerdict:
      return !bench.decoder.delivery_open() && bench.decoder.verdicts_owed() > 0;
    case Phase::kIdle:
      return true;
  }
  return false;
}

// Every accepted request has its completion and the decoder owes nothing
bool settled(RrsEnv& env) {
  for (const auto& host : env.bench.tracked)
    if (host.accepted != 0 && !host.lost && env.bench.completion(host.request.tag) == nullptr)
      return false;
  return !env.bench.cmp_valid && env.bench.decoder.idle() && !env.bench.requests.presenting();
}

// Runs until the phase, true when it came
bool reach(RrsEnv& env, Phase phase, bool hold_port) {
  if (phase == Phase::kIdle) {
    env.bench.requests.paused = true;
    const bool idle = env.bench.run_until([&]() { return settled(env); }, kDrainLimit);
    if (!idle) throw TestAbort("requests did not settle before an idle abort");
    return true;
  }
  // A request left presented would be taken once the abort frees its context
  env.bench.requests.paused = hold_port;
  bool drained = false;
  const bool reached = env.bench.run_until(
      [&]() {
        drained = hold_port && settled(env);
        return drained ||
               (in_phase(env, phase) && !(hold_port && env.bench.requests.presenting()));
      },
      kPhaseLimit);
  if (drained) return false;
  if (reached) env.bench.run(static_cast<uint64_t>(env.rng.range(0, 6)));
  return reached;
}

// ============================================================================
// Common checks
// ============================================================================
// Idle block: nothing running, every credit in the count, every tag free
void check_quiet(RrsEnv& env, const StreamPlan& plan, const char* when) {
  const uint32_t status = env.status();
  const uint32_t tags = env.read(RYG_RRS_TAGS);
  env.expect(RYG_RRS_STATUS_RUNNING(status) == 0 && !(status & RYG_RRS_STATUS_BUSY) &&
                 !(status & RYG_RRS_STATUS_ABORTING),
             format("%s: STATUS %08X not idle", when, status));
  env.expect(RYG_RRS_STATUS_OWNED(status) == 0 && RYG_RRS_STATUS_BUFFERS(status) == 0,
             format("%s: STATUS %08X shows owned dies or taken buffers", when, status));
  env.expect(static_cast<int>(RYG_RRS_STATUS_CREDITS(status)) == plan.setup.slots,
             format("%s: STATUS.CREDITS %u, the decoder granted %d slots", when,
                    RYG_RRS_STATUS_CREDITS(status), plan.setup.slots));
  env.expect(RYG_RRS_TAGS_RESERVED(tags) == 0,
             format("%s: TAGS %04X reserved with no verdict owed", when, tags));
}

void check_irq(RrsEnv& env, uint32_t bit, const char* name) {
  const uint32_t value = env.read(RYG_RRS_IRQ_STATUS);
  env.expect((value & bit) != 0, format("IRQ_STATUS.%s clear, IRQ_STATUS %08X", name, value));
  env.write(RYG_RRS_IRQ_STATUS, bit);
}

void check_dies_obeyed(RrsEnv& env) {
  for (int die = 0; die < 4; ++die)
    env.expect(env.bench.dies[die].ignored_cycles() == 0,
               format("die %d ignored %llu bus cycles while busy", die,
                      static_cast<unsigned long long>(env.bench.dies[die].ignored_cycles())));
  env.expect(env.bench.channel.violations == 0, "the channel checker saw violations");
}

// Counters that aborts and PHY errors leave exact, with no reset in the run
void check_counts(RrsEnv& env) {
  uint64_t accepted = 0;
  for (const auto& host : env.bench.tracked) accepted += host.accepted != 0;
  const struct {
    const char* name;
    uint32_t address;
    uint64_t expected;
  } counters[] = {
      {"CNT_ACCEPTED", RYG_RRS_CNT_ACCEPTED, accepted},
      {"CNT_COMPLETED", RYG_RRS_CNT_COMPLETED, env.bench.completions.taken.size()},
      {"CNT_DELIVERIES", RYG_RRS_CNT_DELIVERIES, env.bench.decoder.deliveries.size()},
  };
  for (const auto& counter : counters) {
    const uint32_t value = env.read(counter.address);
    env.expect(value == counter.expected,
               format("%s reads %u, expected %llu", counter.name, value,
                      static_cast<unsigned long long>(counter.expected)));
  }
}

void finish_stream(RrsEnv& env, const StreamPlan& plan) {
  env.bench.requests.paused = false;
  const bool drained = env.drain(kDrainLimit);

  // Outcomes of the run, for the coverage of the seed list
  static const char* const kNames[] = {"ok",          "invalid",     "uncorrectable",
                                       "soft_range",  "aborted",     "phy_timeout",
                                       "phy_length",  "status_fail", "die_timeout",
                                       "verdict_timeout"};
  std::array<int, 10> statuses{};
  int soft_passes = 0;
  int retried_passes = 0;
  for (const auto& record : env.bench.completions.taken) {
    const RrsCompletion& got = record.completion;
    if (got.status >= 0 && got.status < 10) ++statuses[static_cast<size_t>(got.status)];
    soft_passes += got.status == kOk && got.soft_started;
    retried_passes += got.status == kOk && !got.soft_started && got.attempts > 1;
  }
  for (size_t status = 0; status < statuses.size(); ++status)
    std::printf("figure status_%s %d\n", kNames[status], statuses[status]);
  std::printf("figure soft_passes %d\n", soft_passes);
  std::printf("figure retried_passes %d\n", retried_passes);
  if (!drained) return;
  check_quiet(env, plan, "end of stream");
  check_dies_obeyed(env);
  if (plan.setup.history)
    for (int group = 0; group < 16; ++group) env.read(RYG_RRS_HISTORY(group));
}

// ============================================================================
// random_stream
// ============================================================================
void churn_tables(RrsEnv& env) {
  Rng& rng = env.rng;
  env.set_tracked(static_cast<int>(rng.range(0, 15)), static_cast<int>(rng.range(0, 14)),
                  any_offset(rng, -64, 63));
  env.set_retry(static_cast<int>(rng.range(0, 31)), static_cast<int>(rng.range(0, 14)),
                any_offset(rng, -32, 31));
  env.write(RYG_RRS_LLR_TABLE(rng.range(0, 3), rng.range(0, 7)), RYG_RRS_LLR_VALUE(llr_value(rng)));
  if (rng.chance(0.3)) env.write(RYG_RRS_HARD_LLR, static_cast<uint32_t>(rng.range(1, 15)));
}

void random_stream(RrsEnv& env, bool table_churn) {
  StreamPlan plan = draw_plan(env);
  start_stream(env, plan);
  const int count = static_cast<int>(env.rng.range(30, 60));
  submit_batch(env, plan, count);

  // Completion stalls and table writes at random points
  while (!env.bench.all_done()) {
    env.bench.completions.stalled = env.rng.chance(0.15);
    env.bench.run_until([&]() { return env.bench.all_done(); },
                        static_cast<uint64_t>(env.rng.range(200, 2500)));
    if (table_churn) churn_tables(env);
    if (env.bench.cycle > 2500000) throw TestAbort("random stream did not drain");
  }
  env.bench.completions.stalled = false;
  finish_stream(env, plan);

  // Counters against the ports, with no abort, reset or error in the run
  uint64_t retries = 0;
  uint64_t soft = 0;
  for (const auto& record : env.bench.completions.taken) {
    retries += static_cast<uint64_t>(std::max(0, record.completion.attempts - 1));
    soft += record.completion.soft_started ? 1 : 0;
  }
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
}

TestRegistration stream("random_stream", [](RrsEnv& env) { random_stream(env, false); });
TestRegistration churn("random_stream_table_writes",
                       [](RrsEnv& env) { random_stream(env, true); });

// ============================================================================
// random_stream_abort
// ============================================================================
void check_abort(RrsEnv& env, Outcomes& outcomes, const std::vector<int>& running,
                 uint64_t abort_at, Phase phase) {
  for (int index : running) {
    const HostRequest& host = env.bench.tracked[static_cast<size_t>(index)];
    const RrsCompletion* got = env.bench.completion(host.request.tag);
    if (got == nullptr) {
      env.expect(false, format("abort in %s: tag %d running at the abort has no completion",
                               phase_name(phase), host.request.tag));
      continue;
    }
    const uint64_t final_at = outcomes.final_at(index);
    const bool still_running = final_at == 0 || final_at > abort_at;
    const bool posted = final_at != 0 && final_at + kPostWindow < abort_at;
    if (still_running && got->status != kAborted)
      env.expect(false, format("abort in %s at cycle %llu: tag %d on die %d still running "
                               "completed with status %d, expected ABORTED",
                               phase_name(phase), static_cast<unsigned long long>(abort_at),
                               host.request.tag, host.request.die, got->status));
    if (posted && got->status == kAborted)
      env.expect(false, format("abort in %s at cycle %llu: tag %d had its last verdict at cycle "
                               "%llu and still completed ABORTED",
                               phase_name(phase), static_cast<unsigned long long>(abort_at),
                               host.request.tag, static_cast<unsigned long long>(final_at)));
  }
}

TestRegistration abort_stream("random_stream_abort", [](RrsEnv& env) {
  StreamPlan plan = draw_plan(env);
  start_stream(env, plan);
  env.bench.tolerate(1u << kAborted);
  Outcomes outcomes(env);
  submit_batch(env, plan, static_cast<int>(env.rng.range(30, 45)));

  // One abort a phase, from a random first phase, each followed by checks
  const int aborts = static_cast<int>(env.rng.range(5, 9));
  const int first = static_cast<int>(env.rng.range(0, kPhases - 1));
  int reached = 0;
  for (int index = 0; index < aborts; ++index) {
    const Phase phase = static_cast<Phase>((first + index) % kPhases);
    if (env.bench.requests.queue.size() < 6) submit_batch(env, plan, 8);
    env.bench.run(static_cast<uint64_t>(env.rng.range(50, 1500)));

    // Most aborts hold the request port first. The others may meet a request
    // transfer in the abort cycle, or take the waiting one once idle.
    const bool hold_port = env.rng.chance(0.7);
    if (!reach(env, phase, hold_port)) {
      std::printf("note abort phase %s not reached\n", phase_name(phase));
      continue;
    }
    ++reached;

    // Requests accepted up to the abort edge, with no completion taken
    // before it, are running at the abort
    env.bench.requests.paused = true;
    std::vector<int> open;
    for (size_t host = 0; host < env.bench.tracked.size(); ++host) {
      const HostRequest& request = env.bench.tracked[host];
      if (!request.lost && (request.accepted == 0 || !env.bench.completion(request.request.tag)))
        open.push_back(static_cast<int>(host));
    }
    const uint32_t unknown_before =
        phase == Phase::kIdle ? RYG_RRS_STATUS_UNKNOWN(env.status()) : 0;
    if (!env.bench.abort()) continue;
    const uint64_t abort_at = env.bench.cycle - kAbortReturn;
    uint64_t flush_at = 0;
    for (uint64_t cycle : env.bench.phy.flush_cycles)
      if (cycle >= abort_at && flush_at == 0) flush_at = cycle;
    std::vector<int> running;
    bool taken_after = false;
    for (int host : open) {
      const uint64_t accepted = env.bench.tracked[static_cast<size_t>(host)].accepted;
      if (accepted != 0 && accepted <= abort_at) running.push_back(host);
      taken_after |= accepted > abort_at;
      if (accepted > abort_at && accepted <= flush_at)
        env.expect(false, format("request accepted at cycle %llu, after the abort at cycle %llu "
                                 "and before its flush",
                                 static_cast<unsigned long long>(accepted),
                                 static_cast<unsigned long long>(abort_at)));
    }
    std::printf("note abort %d in %s at cycle %llu, flush at cycle %llu, %zu running%s\n", index,
                phase_name(phase), static_cast<unsigned long long>(abort_at),
                static_cast<unsigned long long>(flush_at), running.size(),
                taken_after ? ", a request taken after it" : "");

    // Everything settles with requests held back, then the block is quiet
    if (!env.bench.run_until([&]() { return settled(env); }, kDrainLimit))
      throw TestAbort(format("requests did not settle after the abort in %s", phase_name(phase)));
    env.bench.run(16);
    check_irq(env, RYG_RRS_IRQ_ABORT_DONE, "ABORT_DONE");
    check_abort(env, outcomes, running, abort_at, phase);

    // An abort of a busy block leaves every die unknown, except one whose
    // poll beat came between the abort and its flush
    uint32_t polled = 0;
    for (const auto& burst : env.bench.phy.bursts)
      if (burst.status && burst.complete && burst.last_cycle + 1 >= abort_at)
        polled |= 1u << burst.target;
    const uint32_t status = env.status();
    if (phase != Phase::kIdle && !taken_after &&
        (RYG_RRS_STATUS_UNKNOWN(status) | polled) != 0xF)
      env.expect(false, format("after the abort in %s: STATUS.UNKNOWN %X, every die expected "
                               "unknown",
                               phase_name(phase), RYG_RRS_STATUS_UNKNOWN(status)));
    if (phase == Phase::kIdle && !taken_after && RYG_RRS_STATUS_UNKNOWN(status) != unknown_before)
      env.expect(false, format("an abort of the idle block changed STATUS.UNKNOWN from %X to %X",
                               unknown_before, RYG_RRS_STATUS_UNKNOWN(status)));
    check_quiet(env, plan, phase_name(phase));
    env.bench.requests.paused = false;
  }
  std::printf("figure aborts_reached %d\n", reached);
  finish_stream(env, plan);
  check_counts(env);
});

// ============================================================================
// random_stream_reset
// ============================================================================
TestRegistration reset_stream("random_stream_reset", [](RrsEnv& env) {
  StreamPlan plan = draw_plan(env);
  start_stream(env, plan);
  submit_batch(env, plan, static_cast<int>(env.rng.range(30, 45)));

  const int resets = static_cast<int>(env.rng.range(3, 6));
  const int first = static_cast<int>(env.rng.range(0, kPhases - 2));
  int reached = 0;
  for (int index = 0; index < resets; ++index) {
    const Phase phase = static_cast<Phase>((first + index) % (kPhases - 1));
    if (env.bench.requests.queue.size() < 6) submit_batch(env, plan, 8);
    env.bench.run(static_cast<uint64_t>(env.rng.range(50, 1500)));
    if (!reach(env, phase, false)) {
      std::printf("note reset phase %s not reached\n", phase_name(phase));
      continue;
    }
    ++reached;

    // A request presented at the reset waits at the port and transfers in
    // the first cycle after it, against tables that are zero again
    env.bench.requests.paused = true;
    const bool presented = env.bench.requests.presenting();
    const RrsRequest waiting = presented ? env.bench.requests.queue.front() : RrsRequest();
    const uint64_t granted = env.bench.decoder.credits_granted;
    std::printf("note reset %d in %s at cycle %llu\n", index, phase_name(phase),
                static_cast<unsigned long long>(env.bench.cycle));
    env.bench.set_reset(true);
    env.bench.run(static_cast<uint64_t>(env.rng.range(1, 8)));
    env.bench.set_reset(false);
    while (env.bench.next_cycle_in_reset()) env.bench.tick();
    const uint64_t first_cycle = env.bench.cycle;

    // First access after reset
    bool slverr = false;
    if (env.rng.chance(0.5)) {
      const uint32_t id = env.bench.read(RYG_RRS_ID, &slverr);
      env.expect(id == RYG_RRS_ID_VALUE && !slverr,
                 format("ID read in the first cycle after reset gave %08X%s", id,
                        slverr ? " with PSLVERR" : ""));
    } else {
      const int offset = static_cast<int>(env.rng.range(-128, 127));
      slverr = env.bench.write(RYG_RRS_TRACKED(5, 9), RYG_RRS_OFFSET(offset));
      const uint32_t back = env.read(RYG_RRS_TRACKED(5, 9));
      env.expect(!slverr && back == RYG_RRS_OFFSET(offset),
                 format("TRACKED written in the first cycle after reset reads %08X, wrote %d%s",
                        back, offset, slverr ? " with PSLVERR" : ""));
    }
    if (presented) {
      const HostRequest* host = nullptr;
      for (const auto& candidate : env.bench.tracked)
        if (candidate.request.tag == waiting.tag && candidate.request.row == waiting.row)
          host = &candidate;
      env.expect(host != nullptr && host->accepted == first_cycle,
                 format("request tag %d presented through reset accepted at cycle %llu, reset "
                        "ended at cycle %llu",
                        waiting.tag, static_cast<unsigned long long>(host ? host->accepted : 0),
                        static_cast<unsigned long long>(first_cycle)));
    }
    const uint32_t status = env.status();
    env.expect(RYG_RRS_STATUS_UNKNOWN(status) == 0xF,
               format("STATUS.UNKNOWN %X after reset, every die expected unknown",
                      RYG_RRS_STATUS_UNKNOWN(status)));

    program(env, plan);
    const uint64_t regranted = granted + static_cast<uint64_t>(plan.setup.slots);
    env.bench.run_until([&]() { return env.bench.decoder.credits_granted >= regranted; }, 200);
    env.expect(env.bench.decoder.credits_granted >= regranted,
               "the decoder did not grant its slots again at link-up");
    if (presented) env.expect_completion(waiting, RYG_RRS_ST_INVALID, 0);
    env.bench.requests.paused = false;
  }
  std::printf("figure resets_reached %d\n", reached);
  finish_stream(env, plan);
});

// ============================================================================
// random_stream_errors
// ============================================================================
enum class Fault { kStallEntry, kStallBurst, kEarlyLast, kLateLast, kStatusFail };

const char* fault_name(Fault fault) {
  static const char* const kNames[] = {"stalled entry", "stalled burst", "early last",
                                       "late last", "status fail"};
  return kNames[static_cast<int>(fault)];
}

struct FiredFault {
  Fault fault = Fault::kStallEntry;
  int status = 0;
  int die = 0;
  bool poll = false;  // a poll ends its owner, or every request waiting on an unknown die
  uint64_t cycle = 0;
  int victims = 0;
};

// Entry presented before each flush, watchdog expiry, and the cycle each
// completion is first shown
struct FlushWatch {
  explicit FlushWatch(RrsEnv& env) {
    env.bench.monitors.push_back([this, &env]() {
      RrsBench& bench = env.bench;
      if (bench.phy_flush && !bench.in_reset()) flushes.push_back({bench.cycle, presented, entry});
      presented = bench.phy_cmd_valid;
      if (presented) entry = bench.phy_cmd_entry;

      // Cycles with an entry refused or a burst silent, restarted by every
      // accepted entry, beat and flush
      const size_t beats = bench.phy.bursts.empty() ? 0 : bench.phy.bursts.back().beats.size();
      const bool progress = bench.phy.entries.size() != entries_seen ||
                            bench.phy.bursts.size() != bursts_seen || beats != beats_seen;
      entries_seen = bench.phy.entries.size();
      bursts_seen = bench.phy.bursts.size();
      beats_seen = beats;
      if (progress || bench.phy_flush || bench.in_reset()) stalled = 0;
      else if (bench.phy_cmd_valid || bench.phy.in_dout()) ++stalled;
      const uint64_t limit = bench.config.watchdog + 16;
      if (bench.config.watchdog != 0 && stalled == limit)
        bench.errors.add("test", format("cycle %llu: no flush after %llu cycles with the "
                                        "channel stalled, WATCHDOG %u",
                                        static_cast<unsigned long long>(bench.cycle),
                                        static_cast<unsigned long long>(limit),
                                        bench.config.watchdog));

      if (shown.size() < bench.tracked.size()) shown.resize(bench.tracked.size(), 0);
      for (size_t host = 0; host < bench.tracked.size(); ++host)
        if (shown[host] == 0 && bench.tracked[host].ended && !bench.tracked[host].lost)
          shown[host] = bench.cycle;
    });
  }
  struct Flush {
    uint64_t cycle = 0;
    bool presented = false;
    uint32_t entry = 0;
  };
  bool presented = false;
  uint32_t entry = 0;
  size_t entries_seen = 0;
  size_t bursts_seen = 0;
  size_t beats_seen = 0;
  uint64_t stalled = 0;
  std::vector<Flush> flushes;
  std::vector<uint64_t> shown;  // first cycle of each completion
};

const HostRequest* data_out_owner(RrsEnv& env, int die) {
  for (const auto& host : env.bench.tracked)
    if (!host.ended && host.accepted != 0 && host.request.die == die &&
        host.request.row == env.bench.dies[die].register_row())
      return &host;
  return nullptr;
}

bool fired_flush(RrsEnv& env, FlushWatch& watch, size_t from) {
  return env.bench.run_until([&]() { return watch.flushes.size() > from; }, kPhaseLimit);
}

// Arms one fault and runs until it fires; false when it never did
bool provoke(RrsEnv& env, const StreamPlan& plan, FlushWatch& watch, Fault fault,
             FiredFault& fired) {
  RrsBench& bench = env.bench;
  fired.fault = fault;
  const size_t flushes = watch.flushes.size();
  switch (fault) {
    case Fault::kStallEntry: {
      fired.status = kPhyTimeout;
      bench.phy.cmd_ready_probability = 0.0;
      const bool seen = fired_flush(env, watch, flushes);
      bench.phy.cmd_ready_probability = plan.cmd_ready;
      if (!seen) return false;
      const FlushWatch::Flush& flush = watch.flushes[flushes];
      if (!flush.presented) throw TestAbort("watchdog flush with no entry presented");
      fired.die = static_cast<int>(RYG_RRS_PHY_ENTRY_TARGET(flush.entry));

      // The template of the stalled entry starts at its own command or the last one taken
      uint8_t command = 0;
      if (RYG_RRS_PHY_ENTRY_KIND(flush.entry) == RYG_RRS_PHY_CMD) {
        command = static_cast<uint8_t>(RYG_RRS_PHY_ENTRY_ARG(flush.entry));
      } else {
        for (auto taken = bench.phy.entries.rbegin(); taken != bench.phy.entries.rend(); ++taken)
          if (taken->kind == static_cast<int>(RYG_RRS_PHY_CMD)) {
            command = static_cast<uint8_t>(taken->arg);
            break;
          }
      }
      fired.poll = command == env.profile.status_cmd || command == env.profile.status_row_cmd;
      fired.cycle = flush.cycle;
      return true;
    }
    case Fault::kStallBurst:
    case Fault::kEarlyLast:
    case Fault::kLateLast: {
      // Data-out faults wait for a column command, the others take the next burst
      int beats = 1;
      const bool data_only = fault == Fault::kEarlyLast || env.rng.chance(0.5);
      if (data_only) {
        const bool seen = bench.run_until(
            [&]() {
              if (!last_command_is(env, env.profile.column_cmd) || bench.phy.in_dout())
                return false;
              const HostRequest* owner = data_out_owner(env, bench.phy.entries.back().target);
              return owner && (fault != Fault::kEarlyLast || owner->request.beats >= 2);
            },
            kPhaseLimit);
        if (!seen) return false;
        beats = data_out_owner(env, bench.phy.entries.back().target)->request.beats;
      }
      const int burst = static_cast<int>(bench.phy.bursts.size());
      if (fault == Fault::kStallBurst) {
        fired.status = kPhyTimeout;
        bench.phy.stall_burst(burst, data_only ? static_cast<int>(env.rng.range(0, beats - 1)) : 0);
      } else {
        fired.status = kPhyLength;
        bench.phy.inject_length_fault(
            burst, fault == Fault::kEarlyLast ? LengthFault::kEarly : LengthFault::kLate,
            fault == Fault::kEarlyLast ? static_cast<int>(env.rng.range(1, beats - 1)) : 1);
      }
      const bool seen = fired_flush(env, watch, flushes);
      bench.phy.stall_burst(-1, 0);
      bench.phy.inject_length_fault(-1, LengthFault::kNone);
      if (!seen || static_cast<int>(bench.phy.bursts.size()) <= burst) return false;
      const PhyBurst& faulted = bench.phy.bursts[static_cast<size_t>(burst)];
      if (faulted.complete) return false;
      fired.die = faulted.target;
      fired.poll = faulted.status;
      fired.cycle = watch.flushes[flushes].cycle;
      return true;
    }
    case Fault::kStatusFail: {
      fired.status = kStatusFail;
      const HostRequest* target = nullptr;
      for (const auto& host : bench.tracked)
        if (host.accepted != 0 && !host.ended && host.waiting_read) target = &host;
      const int die = target ? target->request.die : static_cast<int>(env.rng.range(0, 3));
      const size_t reads = bench.dies.reads.size();
      bench.dies[die].fail_next_reads(1);
      size_t checked = bench.phy.bursts.size();
      uint64_t seen_at = 0;
      bench.run_until(
          [&]() {
            for (; checked < bench.phy.bursts.size(); ++checked) {
              const PhyBurst& burst = bench.phy.bursts[checked];
              if (checked + 1 == bench.phy.bursts.size() && bench.phy.in_dout()) break;
              if (burst.target == die && burst.status && !burst.beats.empty() &&
                  (burst.beats[0] & bench.config.fail_mask) != 0 &&
                  (burst.beats[0] & bench.config.ready_mask) ==
                      static_cast<uint64_t>(bench.config.ready_mask) &&
                  bench.dies.reads.size() > reads) {
                seen_at = bench.cycle;
                return true;
              }
            }
            return false;
          },
          kPhaseLimit);
      bench.dies[die].fail_next_reads(0);
      if (seen_at == 0) return false;
      fired.die = die;
      fired.cycle = seen_at;
      return true;
    }
  }
  return false;
}

// Every error status belongs to a fault of its kind on its die, and each
// fault ended its owner alone, or the waiting requests of a die with none
void check_victims(RrsEnv& env, const FlushWatch& watch, std::vector<FiredFault>& faults) {
  for (size_t index = 0; index < env.bench.tracked.size(); ++index) {
    const HostRequest& host = env.bench.tracked[index];
    const RrsCompletion* got =
        host.accepted != 0 ? env.bench.completion(host.request.tag) : nullptr;
    if (got == nullptr || (got->status != kPhyTimeout && got->status != kPhyLength &&
                           got->status != kStatusFail))
      continue;
    const uint64_t shown = index < watch.shown.size() ? watch.shown[index] : 0;
    std::printf("note tag %d on die %d completed with status %d, shown at cycle %llu\n",
                got->tag, host.request.die, got->status, static_cast<unsigned long long>(shown));
    FiredFault* cause = nullptr;
    for (auto& fault : faults)
      if (fault.status == got->status && fault.die == host.request.die && fault.cycle <= shown &&
          host.accepted <= fault.cycle + 4)
        cause = &fault;
    if (cause == nullptr) {
      env.expect(false, format("tag %d on die %d completed with status %d at cycle %llu, with no "
                               "such fault on its die",
                               got->tag, host.request.die, got->status,
                               static_cast<unsigned long long>(shown)));
      continue;
    }
    ++cause->victims;
  }
  for (const auto& fault : faults) {
    if (fault.victims == 0)
      for (size_t index = 0; index < env.bench.tracked.size(); ++index) {
        const HostRequest& host = env.bench.tracked[index];
        const uint64_t shown = index < watch.shown.size() ? watch.shown[index] : 0;
        const RrsCompletion* got = env.bench.completion(host.request.tag);
        if (host.request.die == fault.die && host.accepted != 0 && host.accepted < fault.cycle &&
            shown > fault.cycle)
          std::printf("note tag %d on die %d, accepted at cycle %llu, running at the fault, "
                      "completed with status %d at cycle %llu\n",
                      host.request.tag, fault.die, static_cast<unsigned long long>(host.accepted),
                      got ? got->status : -1, static_cast<unsigned long long>(shown));
      }
    if (fault.victims == 0 || (!fault.poll && fault.victims > 1))
      env.expect(false, format("%s on die %d at cycle %llu (%s) ended %d requests, expected %s",
                               fault_name(fault.fault), fault.die,
                               static_cast<unsigned long long>(fault.cycle),
                               fault.poll ? "poll" : "owned die", fault.victims,
                               fault.poll ? "at least one" : "exactly one"));
  }
}

TestRegistration error_stream("random_stream_errors", [](RrsEnv& env) {
  StreamPlan plan = draw_plan(env);
  plan.setup.watchdog = static_cast<uint32_t>(env.rng.range(120, 400));
  start_stream(env, plan);
  env.bench.tolerate((1u << kPhyTimeout) | (1u << kPhyLength) | (1u << kStatusFail));
  FlushWatch watch(env);
  submit_batch(env, plan, static_cast<int>(env.rng.range(30, 45)));

  std::vector<FiredFault> faults;
  const int count = static_cast<int>(env.rng.range(5, 8));
  const int first = static_cast<int>(env.rng.range(0, 4));
  for (int index = 0; index < count; ++index) {
    const Fault fault = static_cast<Fault>((first + index) % 5);
    if (env.bench.requests.queue.size() < 6) submit_batch(env, plan, 8);
    env.bench.run(static_cast<uint64_t>(env.rng.range(100, 2500)));
    FiredFault fired;
    if (!provoke(env, plan, watch, fault, fired)) {
      std::printf("note fault %s did not fire\n", fault_name(fault));
      continue;
    }
    std::printf("note fault %s on die %d at cycle %llu%s\n", fault_name(fault), fired.die,
                static_cast<unsigned long long>(fired.cycle), fired.poll ? ", poll" : "");
    if (fault == Fault::kStallEntry)
      std::printf("note stalled entry %06X\n", watch.flushes.back().entry);
    faults.push_back(fired);
    env.bench.run(16);
    check_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  }
  std::printf("figure faults_fired %zu\n", faults.size());
  finish_stream(env, plan);
  check_counts(env);
  check_victims(env, watch, faults);
});

}  // namespace
}  // namespace tb::rrs
