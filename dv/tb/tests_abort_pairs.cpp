// ============================================================================
// tests_abort_pairs.cpp
// Aborts back to back and in an error's flush cycle
// ============================================================================

#include <algorithm>
#include <string>
#include <vector>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

constexpr uint64_t kFlushAfterSetup = 3;
constexpr uint64_t kAbortIdleTarget = 32;
constexpr uint64_t kFlushAfterEvent = 8;
constexpr uint64_t kCaseLimit = 2000000;
constexpr uint32_t kWatchdog = 200;
constexpr int kStallBeats = 40;
constexpr int kFaultBeat = 100;
constexpr unsigned kRecordStatusShift = 16;

// Write responses slower than two of the longest reads, so that from the
// second read of a job on a record write is always waiting for its response,
// and the completion of an aborted job with it
constexpr int kSlowResponseMin = 6000;
constexpr int kSlowResponseMax = 6500;

// Beats of the read in flight at the abort, before it and still to come. The
// read before it then ends far from the flush, where the counting rule is
// fixed, and the read in flight cannot end before the flush.
constexpr size_t kBeatsBefore = 12;
constexpr size_t kBeatsAfter = 8;

const char* const kVendors[] = {"vendor_a", "vendor_b", "vendor_c"};
const uint32_t kPageLengths[] = {64, 257, 1024, 2324};

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
void configure_from_seed(TestEnv& env) {
  const char* vendor = kVendors[env.rng.range(0, 2)];
  const int mode = static_cast<int>(env.rng.range(0, 3));
  env.configure(vendor, mode);
  std::printf("setup: %s mode %d\n", vendor, mode);
}

ryg::Descriptor page_job(TestEnv& env, uint32_t level, uint32_t page_beats) {
  ryg::Descriptor desc = env.descriptor();
  desc.level = level;
  desc.pages = 2;
  desc.step = 16;
  desc.start = env.profile.min_offset;
  desc.levels = static_cast<uint32_t>(
      std::min(5, (env.profile.max_offset - env.profile.min_offset) / 16 + 1));
  desc.repeat = static_cast<uint32_t>(env.rng.range(1, 2));
  desc.page_beats = page_beats;
  desc.read_records = true;
  desc.hist_dump = true;
  return desc;
}

ryg::Descriptor short_job(TestEnv& env, uint32_t level) {
  ryg::Descriptor desc = page_job(env, level, 64);
  desc.pages = 1;
  desc.repeat = 1;
  return desc;
}

uint64_t record_address(const ryg::Descriptor& desc, unsigned beat) {
  return desc.result_base + RYG_MEM_JOB_RECORD + 8ull * beat;
}

std::vector<uint64_t> flushes_from(TestEnv& env, uint64_t first) {
  std::vector<uint64_t> cycles;
  for (uint64_t cycle : env.bench.phy.flush_cycles)
    if (cycle >= first) cycles.push_back(cycle);
  return cycles;
}

std::string list_cycles(const std::vector<uint64_t>& cycles) {
  std::string text;
  for (uint64_t cycle : cycles)
    text += format("%s%llu", text.empty() ? "" : " ", static_cast<unsigned long long>(cycle));
  return text.empty() ? "none" : text;
}

// The flush cycles after `first` are exactly `expected`
void check_flushes(TestEnv& env, const std::string& name, uint64_t first,
                   const std::vector<uint64_t>& expected) {
  const std::vector<uint64_t> seen = flushes_from(env, first);
  std::printf("%s: flush cycles %s, expected %s\n", name.c_str(), list_cycles(seen).c_str(),
              list_cycles(expected).c_str());
  env.expect(seen == expected, format("%s: flush cycles %s, expected %s", name.c_str(),
                                      list_cycles(seen).c_str(), list_cycles(expected).c_str()));
}

void slow_responses(TestEnv& env) {
  env.bench.mem.b_latency_min = kSlowResponseMin;
  env.bench.mem.b_latency_max = kSlowResponseMax;
}

void default_memory(TestEnv& env) {
  env.bench.mem.b_latency_min = 1;
  env.bench.mem.b_latency_max = 12;
}

// A read of the job from burst `first` to before burst `end` in flight, with
// enough beats on either side and every write response still far off
bool reach_page_read(TestEnv& env, size_t first, size_t end, size_t beats_before,
                     uint64_t margin) {
  Bench& bench = env.bench;
  bool inside = false;
  bench.run_until([&]() {
    const auto& bursts = bench.phy.bursts;
    if (bursts.size() > end) return true;
    if (bursts.size() <= first || !bench.phy.in_dout()) return false;
    const PhyBurst& burst = bursts.back();
    const size_t sent = burst.beats.size();
    const uint64_t due = bench.mem.next_response_due();
    inside = sent >= beats_before &&
             sent + kBeatsAfter <= static_cast<size_t>(burst.beats_asked) &&
             due > bench.cycle + margin;
    return inside;
  }, kCaseLimit);
  return inside;
}

// ABORT with its SETUP in this cycle; false when refused
bool write_abort(TestEnv& env) { return !env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT); }

// ENGINE_BUSY polled until clear, in cycles after `since`
uint64_t idle_after(TestEnv& env, uint64_t since) {
  for (int poll = 0; poll < 4000; ++poll)
    if (!(env.status() & RYG_STATUS_ENGINE_BUSY)) return env.bench.cycle - since;
  return 0;
}

bool wait_axi_quiet(TestEnv& env) {
  for (int poll = 0; poll < 100000; ++poll) {
    if (!(env.status() & RYG_STATUS_AXI_BUSY) && env.bench.mem.idle()) return true;
    env.bench.run(8);
  }
  return false;
}

JobOptions aborted_options(uint64_t stop_cycle) {
  JobOptions options;
  options.ending = Ending::kAborted;
  options.readback = false;
  options.llr_registers = false;
  options.stop_cycle = stop_cycle;
  return options;
}

// The next job runs the pending restore, and only that, ahead of its start
void run_next_job(TestEnv& env, const std::string& name, uint32_t level, uint64_t since) {
  default_memory(env);
  const JobReport report = env.run(short_job(env, level));
  env.sb.check_equal(name + ": status of the next job", RYG_COMP_STATUS(report.comp_lo),
                     RYG_STATUS_OK);
  if (report.first_entry < 0) return;
  const uint64_t start = env.bench.phy.entries[static_cast<size_t>(report.first_entry)].cycle;
  const int index = ryg::level_table_index(report.desc.mode, report.desc.level);
  size_t restores = 0, changes = 0;
  for (const FeatureEvent& feature : env.bench.dies.features) {
    if (feature.target != static_cast<int>(report.desc.target) || feature.cycle <= since ||
        feature.cycle >= start)
      continue;
    ++changes;
    restores += feature.level_index == index && feature.offset == 0;
  }
  env.expect(changes == 1 && restores == 1,
             format("%s: %zu level changes ahead of the next job, %zu of them to offset 0, "
                    "expected the one restore", name.c_str(), changes, restores));
}

// ----------------------------------------------------------------------------
// Two aborts of one job in its page read
// ----------------------------------------------------------------------------
// The second SETUP comes `gap` cycles after the first. Two cycles apart, the
// flush of the first abort is due when the second takes effect and serves
// both. Further apart, the job is still active after that flush, so the
// second abort flushes on its own.
void abort_pair(TestEnv& env, uint32_t level, uint64_t gap, int round) {
  const std::string name = format("round %d, aborts %llu cycles apart", round,
                                  static_cast<unsigned long long>(gap));
  const uint32_t page_beats = kPageLengths[env.rng.range(0, 3)];
  env.bench.phy.gap_probability = env.rng.chance(0.5) ? 0.0 : 0.2;
  env.bench.phy.dout_latency = static_cast<int>(env.rng.range(1, 6));
  slow_responses(env);

  ryg::Descriptor desc = page_job(env, level, page_beats);
  const size_t first_burst = env.bench.phy.bursts.size();
  env.sb.push(desc);
  env.sb.push(short_job(env, level));
  const size_t reads = static_cast<size_t>(desc.levels) * desc.repeat * desc.pages;
  const size_t skip = static_cast<size_t>(env.rng.range(0, static_cast<int64_t>(reads) - 1));
  const size_t before = kBeatsBefore + static_cast<size_t>(env.rng.range(
                                           0, page_beats - kBeatsBefore - kBeatsAfter));
  const bool reached =
      reach_page_read(env, first_burst + skip, first_burst + reads, before, gap + 24);
  if (!reached)
    throw TestAbort(format("%s: no read from read %zu of %zu on reached beat %zu of %u with a "
                           "write response outstanding",
                           name.c_str(), skip, reads, before, page_beats));

  // Aborts
  const uint64_t first_setup = env.bench.cycle;
  const size_t burst_index = env.bench.phy.bursts.size() - 1;
  const size_t beats_sent = env.bench.phy.bursts.back().beats.size();
  env.expect(write_abort(env), name + ": first abort refused");
  if (gap > 2) env.bench.run(gap - 2);
  const uint64_t second_setup = env.bench.cycle;
  env.expect(write_abort(env), name + ": second abort refused");
  const uint64_t second_done = env.bench.cycle;
  const uint32_t state = env.status();
  std::printf("%s: page_beats %u, SETUP in cycles %llu and %llu, read %zu of the job at beat %zu, "
              "STATUS %08x after the second\n",
              name.c_str(), page_beats, static_cast<unsigned long long>(first_setup),
              static_cast<unsigned long long>(second_setup), burst_index - first_burst, beats_sent,
              state);
  if (second_setup != first_setup + gap)
    throw TestAbort(format("%s: second SETUP in cycle %llu, planned %llu", name.c_str(),
                           static_cast<unsigned long long>(second_setup),
                           static_cast<unsigned long long>(first_setup + gap)));
  if (!(state & RYG_STATUS_JOB_ACTIVE))
    throw TestAbort(name + ": the aborted job had completed before the second abort");

  const uint64_t idle = idle_after(env, second_done);
  std::printf("figure abort_pair_idle %llu cycles (target %llu)\n",
              static_cast<unsigned long long>(idle),
              static_cast<unsigned long long>(kAbortIdleTarget));
  env.expect(idle != 0 && idle <= kAbortIdleTarget,
             format("%s: ENGINE_BUSY clear %llu cycles after the second abort (0 is never)",
                    name.c_str(), static_cast<unsigned long long>(idle)));
  env.expect(wait_axi_quiet(env), name + ": AXI never quiet");

  // Completions, ABORTED then FLUSHED
  const JobReport stopped = env.sb.finish(aborted_options(first_setup));
  env.sb.check_equal(name + ": status of the running job", RYG_COMP_STATUS(stopped.comp_lo),
                     RYG_STATUS_ABORTED);
  JobOptions flushed;
  flushed.ending = Ending::kFlushed;
  const JobReport dropped = env.sb.finish(flushed);
  env.sb.check_equal(name + ": status of the queued job", RYG_COMP_STATUS(dropped.comp_lo),
                     RYG_STATUS_FLUSHED);
  env.expect(!(env.status() & RYG_STATUS_COMP_VALID), name + ": completions left over");
  const PhyBurst& burst = env.bench.phy.bursts.at(burst_index);
  env.expect(burst.flushed && !burst.complete, name + ": the read in flight was not flushed");

  // Flush cycles
  env.bench.run(200);
  std::vector<uint64_t> expected = {first_setup + kFlushAfterSetup};
  if (gap > 2) expected.push_back(second_setup + kFlushAfterSetup);
  check_flushes(env, name, first_setup, expected);
  env.expect(env.status() & RYG_STATUS_RESTORE_PEND, name + ": RESTORE_PEND clear");
  run_next_job(env, name, level, expected.back());
}

TestRegistration abort_pair_back_to_back("abort_pair_back_to_back", [](TestEnv& env) {
  env.start();
  configure_from_seed(env);
  const uint32_t level = static_cast<uint32_t>(env.rng.range(0, mode_levels(env.mode) - 1));
  for (int round = 0; round < 6; ++round) abort_pair(env, level, 2, round);
});

TestRegistration abort_pair_late("abort_pair_late", [](TestEnv& env) {
  env.start();
  configure_from_seed(env);
  const uint32_t level = static_cast<uint32_t>(env.rng.range(0, mode_levels(env.mode) - 1));
  int round = 0;
  for (uint64_t gap = 3; gap <= 7; ++gap) abort_pair(env, level, gap, round++);
  for (int extra = 0; extra < 3; ++extra)
    abort_pair(env, level, static_cast<uint64_t>(env.rng.range(2, 7)), round++);
});

// ----------------------------------------------------------------------------
// An abort in the flush cycle of a PHY error
// ----------------------------------------------------------------------------
// A job of the same shape first fails alone, which gives the cycles from the
// error's cause to its flush. The later jobs fail the same way, and the
// abort's SETUP is placed from the flush cycle that follows: one cycle ahead
// of it, so that the abort takes effect in the flush cycle and that flush
// serves it, or in it, so that the job is still active after the flush and
// the abort flushes on its own.
enum class PhyError { kTimeout, kLength };

struct ErrorCase {
  PhyError error;
  size_t burst = 0;
};

const char* error_name(PhyError error) {
  return error == PhyError::kTimeout ? "watchdog expiry" : "length error";
}

int error_status(PhyError error) {
  return error == PhyError::kTimeout ? RYG_STATUS_PHY_TIMEOUT : RYG_STATUS_PHY_LENGTH;
}

void arm_error(TestEnv& env, ErrorCase& fault, size_t read) {
  fault.burst = env.bench.phy.bursts.size() + read;
  if (fault.error == PhyError::kTimeout)
    env.bench.phy.stall_burst(static_cast<int>(fault.burst), kStallBeats);
  else
    env.bench.phy.inject_length_fault(static_cast<int>(fault.burst), LengthFault::kEarly,
                                      kFaultBeat);
}

void disarm_error(TestEnv& env) {
  env.bench.phy.stall_burst(-1, 0);
  env.bench.phy.inject_length_fault(-1, LengthFault::kNone);
}

// Cycle of the error's cause: the stalled burst's last beat, or the beat with
// the early last flag. With no gaps between beats the latter is known from
// the burst's first beat on.
bool reach_cause(TestEnv& env, const ErrorCase& fault, uint64_t* cause) {
  Bench& bench = env.bench;
  const bool reached = bench.run_until([&]() {
    if (bench.phy.bursts.size() <= fault.burst) return false;
    const PhyBurst& burst = bench.phy.bursts[fault.burst];
    return fault.error == PhyError::kTimeout
               ? burst.beats.size() == static_cast<size_t>(kStallBeats)
               : !burst.beats.empty();
  }, kCaseLimit);
  if (!reached) return false;
  const PhyBurst& burst = bench.phy.bursts[fault.burst];
  *cause = fault.error == PhyError::kTimeout ? burst.last_cycle
                                             : burst.first_cycle + kFaultBeat - 1;
  return true;
}

uint64_t seen_cause(TestEnv& env, const ErrorCase& fault) {
  const PhyBurst& burst = env.bench.phy.bursts.at(fault.burst);
  return fault.error == PhyError::kTimeout ? burst.last_cycle : burst.fault_cycle;
}

void abort_in_error_flush(TestEnv& env, PhyError error, uint32_t level) {
  const uint32_t page_beats = 2 * kFaultBeat + static_cast<uint32_t>(env.rng.range(0, 300));
  env.bench.phy.gap_probability = 0.0;
  env.bench.phy.dout_latency = static_cast<int>(env.rng.range(1, 6));
  slow_responses(env);

  // Calibration
  ErrorCase fault{error};
  ryg::Descriptor desc = page_job(env, level, page_beats);
  desc.repeat = 1;
  const size_t reads = static_cast<size_t>(desc.levels) * desc.pages;
  const size_t read = static_cast<size_t>(env.rng.range(1, static_cast<int64_t>(reads) - 1));
  arm_error(env, fault, read);
  env.sb.push(desc);
  uint64_t cause = 0;
  if (!reach_cause(env, fault, &cause))
    throw TestAbort(format("%s: the faulty read never started", error_name(error)));
  JobOptions failed;
  failed.ending = Ending::kFailed;
  failed.failed_status = error_status(error);
  env.sb.finish(failed);
  disarm_error(env);
  env.expect(seen_cause(env, fault) == cause,
             format("%s: cause in cycle %llu, planned %llu", error_name(error),
                    static_cast<unsigned long long>(seen_cause(env, fault)),
                    static_cast<unsigned long long>(cause)));
  const std::vector<uint64_t> alone = flushes_from(env, cause);
  if (alone.size() != 1)
    throw TestAbort(format("%s alone: flush cycles %s, expected one", error_name(error),
                           list_cycles(alone).c_str()));
  const uint64_t delay = alone.front() - cause;
  std::printf("%s alone: cause in cycle %llu, flush %llu cycles later\n", error_name(error),
              static_cast<unsigned long long>(cause), static_cast<unsigned long long>(delay));
  const uint64_t earliest = error == PhyError::kLength ? 0 : kWatchdog;
  env.expect(delay >= earliest && delay <= earliest + kFlushAfterEvent,
             format("%s alone: flush %llu cycles after the cause", error_name(error),
                    static_cast<unsigned long long>(delay)));
  run_next_job(env, error_name(error), level, alone.front());

  // The abort one cycle ahead of the flush cycle, and in it
  for (int lead = 1; lead >= 0; --lead) {
    const std::string name = format("%s, abort SETUP %d cycle%s ahead of its flush",
                                    error_name(error), lead, lead == 1 ? "" : "s");
    ryg::Descriptor job = page_job(env, level, page_beats);
    job.repeat = 1;
    arm_error(env, fault, read);
    env.sb.allow_writes(record_address(job, 0), record_address(job, RYG_MEM_JOB_RECORD_BEATS) - 1);
    const uint64_t pushed = env.bench.cycle;
    env.sb.push(job);
    env.sb.push(short_job(env, level));
    uint64_t planned_cause = 0;
    if (!reach_cause(env, fault, &planned_cause))
      throw TestAbort(name + ": the faulty read never started");
    const uint64_t flush = planned_cause + delay;
    const uint64_t setup = flush - static_cast<uint64_t>(lead);
    if (setup <= env.bench.cycle) throw TestAbort(name + ": the SETUP cycle has passed");
    env.bench.run(setup - env.bench.cycle);

    env.expect(write_abort(env), name + ": abort refused");
    const uint64_t done = env.bench.cycle;
    const uint32_t state = env.status();
    std::printf("%s: cause in cycle %llu, flush due in cycle %llu, SETUP in cycle %llu, STATUS "
                "%08x after it\n",
                name.c_str(), static_cast<unsigned long long>(planned_cause),
                static_cast<unsigned long long>(flush), static_cast<unsigned long long>(setup),
                state);
    if (!(state & RYG_STATUS_JOB_ACTIVE))
      throw TestAbort(name + ": the failed job had completed before the abort");
    const uint64_t idle = idle_after(env, done);
    env.expect(idle != 0 && idle <= kAbortIdleTarget,
               format("%s: ENGINE_BUSY clear %llu cycles after the abort (0 is never)",
                      name.c_str(), static_cast<unsigned long long>(idle)));
    env.expect(wait_axi_quiet(env), name + ": AXI never quiet");
    disarm_error(env);

    // Completions: the abort turns the failed job into ABORTED
    const JobReport stopped = env.sb.finish(aborted_options(planned_cause));
    env.sb.check_equal(name + ": status of the failed job", RYG_COMP_STATUS(stopped.comp_lo),
                       RYG_STATUS_ABORTED);
    JobOptions flushed;
    flushed.ending = Ending::kFlushed;
    const JobReport dropped = env.sb.finish(flushed);
    env.sb.check_equal(name + ": status of the queued job", RYG_COMP_STATUS(dropped.comp_lo),
                       RYG_STATUS_FLUSHED);
    if (env.bench.mem.written_since(record_address(job, 0), pushed))
      env.sb.check_equal(name + ": job record status",
                         (env.bench.mem.read(record_address(job, 0)) >> kRecordStatusShift) & 0xF,
                         static_cast<uint64_t>(error_status(error)));
    env.expect(seen_cause(env, fault) == planned_cause,
               format("%s: cause in cycle %llu, planned %llu", name.c_str(),
                      static_cast<unsigned long long>(seen_cause(env, fault)),
                      static_cast<unsigned long long>(planned_cause)));

    // Flush cycles
    env.bench.run(200);
    std::vector<uint64_t> expected = {flush};
    if (lead == 0) expected.push_back(setup + kFlushAfterSetup);
    check_flushes(env, name, planned_cause, expected);
    env.expect(env.status() & RYG_STATUS_RESTORE_PEND, name + ": RESTORE_PEND clear");
    run_next_job(env, name, level, expected.back());
  }
}

TestRegistration abort_in_error_flush_test("abort_in_error_flush", [](TestEnv& env) {
  env.start();
  configure_from_seed(env);
  const uint32_t level = static_cast<uint32_t>(env.rng.range(0, mode_levels(env.mode) - 1));
  env.sb.write(RYG_WATCHDOG, kWatchdog);
  abort_in_error_flush(env, PhyError::kTimeout, level);
  abort_in_error_flush(env, PhyError::kLength, level);
});

}  // namespace
}  // namespace tb
