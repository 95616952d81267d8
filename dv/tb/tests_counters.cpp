// ============================================================================
// tests_counters.cpp
// Counters and stray beats around aborts and errors
// ============================================================================

#include <algorithm>
#include <map>
#include <set>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

// Cycles from a read's last beat to the flush cycle
constexpr uint64_t kAlwaysCompletes = 13;
constexpr uint64_t kMayComplete = 5;
constexpr uint64_t kFlushAfterAbortSetup = 3;

constexpr uint64_t kJobLimit = 400000;
constexpr uint64_t kNoFlush = uint64_t{1} << 62;

// ----------------------------------------------------------------------------
// Beat log
// ----------------------------------------------------------------------------
// A monitor call sees the PHY after the clock edge of the cycle before, so a
// beat found there transferred in that cycle.
struct BeatLog {
  std::vector<uint64_t> cycles;
  std::vector<size_t> seen;
  uint64_t trailing = 0;
};

void watch_beats(TestEnv& env, BeatLog& log) {
  Bench& bench = env.bench;
  log.seen.clear();
  for (const PhyBurst& burst : bench.phy.bursts) log.seen.push_back(burst.beats.size());
  log.trailing = bench.phy.stray_beats_sent;
  bench.monitors.push_back([&bench, &log]() {
    const auto& bursts = bench.phy.bursts;
    size_t fresh = static_cast<size_t>(bench.phy.stray_beats_sent - log.trailing);
    log.trailing = bench.phy.stray_beats_sent;
    const size_t from = log.seen.empty() ? 0 : log.seen.size() - 1;
    log.seen.resize(bursts.size(), 0);
    for (size_t index = from; index < bursts.size(); ++index) {
      fresh += bursts[index].beats.size() - log.seen[index];
      log.seen[index] = bursts[index].beats.size();
    }
    for (size_t beat = 0; beat < fresh; ++beat) log.cycles.push_back(bench.cycle - 1);
  });
}

uint64_t beats_between(const BeatLog& log, uint64_t first, uint64_t last) {
  return static_cast<uint64_t>(std::count_if(
      log.cycles.begin(), log.cycles.end(),
      [&](uint64_t cycle) { return cycle >= first && cycle <= last; }));
}

// Stray beats by the counting rule, over the cycles from first to last: a DOUT
// is outstanding from the cycle after its transfer up to its page_beats-th
// beat, or up to the cycle before a flush cycle, and a DOUT that transfers in
// the cycle before a flush cycle never is.
uint64_t stray_by_rule(TestEnv& env, const BeatLog& log, uint64_t first, uint64_t last) {
  std::map<uint64_t, int> douts;
  for (const PhyEntry& entry : env.bench.phy.entries)
    if (entry.kind == RYG_PHY_DOUT && entry.cycle >= first && entry.cycle <= last)
      douts[entry.cycle] = static_cast<int>(entry.arg & 0xFFF);
  const std::set<uint64_t> flushes(env.bench.phy.flush_cycles.begin(),
                                   env.bench.phy.flush_cycles.end());
  std::map<uint64_t, int> beats;
  for (uint64_t cycle : log.cycles)
    if (cycle >= first && cycle <= last) ++beats[cycle];

  bool outstanding = false;
  int left = 0;
  uint64_t stray = 0;
  for (uint64_t cycle = first; cycle <= last; ++cycle) {
    if (flushes.count(cycle)) outstanding = false;
    auto beat = beats.find(cycle);
    if (beat != beats.end()) {
      for (int count = 0; count < beat->second; ++count) {
        if (outstanding) {
          if (--left == 0) outstanding = false;
        } else {
          ++stray;
        }
      }
    }
    auto dout = douts.find(cycle);
    if (dout != douts.end() && !flushes.count(cycle + 1)) {
      outstanding = true;
      left = dout->second;
    }
  }
  return stray;
}

// ----------------------------------------------------------------------------
// Jobs outside the scoreboard
// ----------------------------------------------------------------------------
// The scoreboard's model counts a read by its last beat alone, which the rule
// leaves open near a flush, so these jobs are judged here.
struct Counters {
  uint32_t pages = 0;
  uint32_t reads = 0;
  uint32_t stray = 0;
};

Counters counters(TestEnv& env) {
  Counters now;
  now.pages = env.sb.read(RYG_CNT_PAGES);
  now.reads = env.sb.read(RYG_CNT_READS);
  now.stray = env.sb.read(RYG_CNT_STRAY);
  return now;
}

struct Case {
  const char* name = "";
  ryg::Descriptor desc;
  Counters before;
  size_t first_burst = 0;
  uint64_t push_cycle = 0;
  uint64_t first_cycle = 0;
  uint32_t comp_lo = 0;
  uint32_t comp_hi = 0;
};

ryg::Descriptor counting_job(TestEnv& env) {
  ryg::Descriptor desc = env.descriptor();
  desc.pages = 2;
  desc.levels = 4;
  desc.step = 16;
  desc.start = -32;
  desc.page_beats = 64;
  return desc;
}

void begin_case(TestEnv& env, Case& job, const char* name, const ryg::Descriptor& desc) {
  job.name = name;
  job.desc = desc;
  env.sb.write(RYG_IRQ_STATUS, RYG_IRQ_STRAY);
  job.before = counters(env);
  job.first_cycle = env.bench.cycle;
  job.first_burst = env.bench.phy.bursts.size();
  if (desc.classify) env.write_class_maps(desc);

  uint32_t words[RYG_DESC_WORDS];
  desc.to_words(words);
  for (unsigned word = 0; word < RYG_DESC_WORDS; ++word)
    env.expect(!env.bench.apb.write(RYG_DESC(word), words[word]),
               format("%s: descriptor word %u refused", name, word));
  env.bench.dies[static_cast<int>(desc.target)].set_sense_level(
      ryg::level_table_index(desc.mode, desc.level));
  env.sb.allow_writes(desc.result_base, desc.result_base + 0xFFFFFF);
  job.push_cycle = env.bench.cycle;
  env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_PUSH), format("%s: push refused", name));
}

// Runs until burst `read` of the job has its first beat, and returns its cycle
uint64_t first_beat(TestEnv& env, const Case& job, size_t read) {
  const size_t burst = job.first_burst + read;
  const auto& bursts = env.bench.phy.bursts;
  if (!env.bench.run_until([&]() { return bursts.size() > burst && !bursts[burst].beats.empty(); },
                           kJobLimit))
    throw TestAbort(format("%s: read %zu never started", job.name, read));
  return bursts[burst].first_cycle;
}

// Cycle of the last beat of a read, with the PHY sending one beat a cycle
uint64_t last_beat_ahead(TestEnv& env, const Case& job, size_t read) {
  return first_beat(env, job, read) + job.desc.page_beats - 1;
}

void run_to(TestEnv& env, uint64_t cycle, const char* what) {
  if (env.bench.cycle > cycle)
    throw TestAbort(format("test setup: %s in cycle %llu, already at %llu", what,
                           static_cast<unsigned long long>(cycle),
                           static_cast<unsigned long long>(env.bench.cycle)));
  env.bench.run(cycle - env.bench.cycle);
}

void wait_flush(TestEnv& env, const Case& job, uint64_t from) {
  if (!env.bench.run_until([&]() { return env.bench.phy.first_flush_from(from) != 0; },
                           kJobLimit))
    throw TestAbort(format("%s: no flush", job.name));
}

void finish_case(TestEnv& env, Case& job) {
  if (!env.sb.wait_completion(job.comp_lo, job.comp_hi, kJobLimit))
    throw TestAbort(format("%s: no completion", job.name));
  env.sb.check_equal(format("%s: completion job_id", job.name), RYG_COMP_JOB_ID(job.comp_lo),
                     job.desc.job_id);
  env.expect(env.wait_idle(kJobLimit), format("%s: block not idle after the job", job.name));
  env.bench.run(8);
}

void complete_case(TestEnv& env, Case& job, uint32_t status) {
  finish_case(env, job);
  env.sb.check_equal(format("%s: completion status", job.name), RYG_COMP_STATUS(job.comp_lo),
                     status);
}

// Reads of the job whose last beat transferred by the given cycle
uint32_t reads_by(TestEnv& env, const Case& job, uint64_t cycle) {
  uint32_t reads = 0;
  const auto& bursts = env.bench.phy.bursts;
  for (size_t index = job.first_burst; index < bursts.size(); ++index)
    if (bursts[index].complete && !bursts[index].flushed && bursts[index].last_cycle <= cycle)
      ++reads;
  return reads;
}

// A bisecting page moves by step, then by halves down to one code, and reads
// once more after the last move
uint32_t reads_per_page(const ryg::Descriptor& desc) {
  if (desc.order != ryg::ORDER_BISECTING) return desc.levels * desc.repeat;
  uint32_t moves = 0;
  for (uint32_t move = desc.step; move != 0; move >>= 1) ++moves;
  return (moves + 1) * desc.repeat;
}

struct Judged {
  uint32_t reads = 0;
  uint32_t pages = 0;
};

// Counters, completion and job record against the rule, for a job that ended
// with the flush in cycle `flush`
Judged judge(TestEnv& env, const Case& job, uint64_t flush, const BeatLog& log) {
  const Counters after = counters(env);
  Judged seen;
  seen.reads = after.reads - job.before.reads;
  seen.pages = after.pages - job.before.pages;
  const uint32_t stray = after.stray - job.before.stray;
  const uint32_t per_page = reads_per_page(job.desc);
  const uint32_t status = RYG_COMP_STATUS(job.comp_lo);

  // Reads and pages
  const uint32_t lowest = flush >= kAlwaysCompletes ? reads_by(env, job, flush - kAlwaysCompletes)
                                                    : 0;
  const uint32_t highest = reads_by(env, job, flush - kMayComplete);
  env.expect(seen.reads >= lowest && seen.reads <= highest,
             format("%s: CNT_READS grew by %u, the rule allows %u to %u (flush in cycle %llu)",
                    job.name, seen.reads, lowest, highest,
                    static_cast<unsigned long long>(flush)));
  env.sb.check_equal(format("%s: CNT_PAGES growth", job.name), seen.pages,
                     seen.reads / per_page);
  env.sb.check_equal(format("%s: completion pages_done", job.name), RYG_COMP_PAGES(job.comp_hi),
                     seen.pages);

  // Job record, written for every status but ABORTED here
  const uint64_t base = job.desc.result_base + RYG_MEM_JOB_RECORD;
  if (status != RYG_STATUS_ABORTED) {
    env.expect(env.bench.mem.written_since(base, job.push_cycle) &&
                   env.bench.mem.written_since(base + 8, job.push_cycle),
               format("%s: job record not written", job.name));
    const uint64_t beat0 = env.bench.mem.read(base);
    const uint64_t beat1 = env.bench.mem.read(base + 8);
    env.sb.check_equal(format("%s: job record status", job.name), (beat0 >> 16) & 0xF, status);
    env.sb.check_equal(format("%s: job record pages_done", job.name), (beat0 >> 32) & 0xFFFF,
                       seen.pages);
    env.sb.check_equal(format("%s: job record reads_done", job.name), beat1 & 0xFFFFFFFF,
                       seen.reads);
  }

  // Stray beats
  const uint64_t want = stray_by_rule(env, log, job.first_cycle, env.bench.cycle);
  env.sb.check_equal(format("%s: CNT_STRAY growth", job.name), stray, want);
  const std::string when = flush == kNoFlush ? std::string("no flush")
                                              : format("flush in cycle %llu",
                                                       static_cast<unsigned long long>(flush));
  std::printf("%s: %s, reads %u, pages %u, stray beats %u\n", job.name, when.c_str(),
              seen.reads, seen.pages, stray);
  const bool flagged = (env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_STRAY) != 0;
  env.expect(flagged == (want != 0), format("%s: IRQ_STATUS.STRAY %s with %llu stray beats",
                                            job.name, flagged ? "set" : "clear",
                                            static_cast<unsigned long long>(want)));
  return seen;
}

// ----------------------------------------------------------------------------
// Abort a few cycles after the last beat of a read
// ----------------------------------------------------------------------------
void abort_sweep(TestEnv& env, const char* label, size_t read, bool classify, bool bisect) {
  BeatLog log;
  watch_beats(env, log);
  int first_counted = -100;
  for (int lead = -1; lead <= static_cast<int>(kAlwaysCompletes - kFlushAfterAbortSetup) + 2;
       ++lead) {
    ryg::Descriptor desc = counting_job(env);
    desc.classify = classify;
    if (bisect) {
      desc.order = ryg::ORDER_BISECTING;
      desc.start = 0;
      desc.bisect_target = 2048;
    }
    const std::string name = format("%s, abort %d cycles after the last beat", label, lead);
    Case job;
    begin_case(env, job, name.c_str(), desc);
    const uint64_t last = last_beat_ahead(env, job, read);
    const uint64_t setup = static_cast<uint64_t>(static_cast<int64_t>(last) + lead);
    run_to(env, setup, "abort SETUP");
    env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), name + ": abort refused");
    complete_case(env, job, RYG_STATUS_ABORTED);

    const PhyBurst& burst = env.bench.phy.bursts.at(job.first_burst + read);
    if (!burst.complete || burst.last_cycle != last)
      throw TestAbort(name + ": the read's last beat did not come when planned");
    const uint64_t flush = env.bench.phy.first_flush_from(setup);
    env.sb.check_equal(name + ": flush cycle after the SETUP cycle", flush - setup,
                       kFlushAfterAbortSetup);
    const Judged seen = judge(env, job, flush, log);

    // The read itself, by the rule's limits before the SETUP cycle
    const bool counted = seen.reads > read;
    if (lead < static_cast<int>(kMayComplete - kFlushAfterAbortSetup))
      env.expect(!counted, name + ": read counted");
    if (lead >= static_cast<int>(kAlwaysCompletes - kFlushAfterAbortSetup))
      env.expect(counted, name + ": read not counted");
    if (counted && first_counted == -100) first_counted = lead;
  }
  std::printf("%s: counted from %d cycles after the last beat\n", label, first_counted);
  env.bench.monitors.clear();
}

TestRegistration counters_abort("counters_abort", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  abort_sweep(env, "read 1", 1, false, false);
  abort_sweep(env, "last read of page 0", 3, false, false);
  abort_sweep(env, "classified read 1", 1, true, false);
  abort_sweep(env, "classified last read of page 0", 3, true, false);
  abort_sweep(env, "bisecting last read of page 0", 5, false, true);
});

// ----------------------------------------------------------------------------
// Aborts at random points of random jobs
// ----------------------------------------------------------------------------
// Beat gaps, DOUT latency, short pages and classified reads move the point at
// which a read completes, within the rule's limits.
TestRegistration counters_abort_random("counters_abort_random", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  const uint32_t page_lengths[] = {1, 2, 15, 16, 17, 64, 300};
  const double gaps[] = {0.0, 0.0, 0.1, 0.5};
  BeatLog log;
  watch_beats(env, log);

  for (int round = 0; round < 60; ++round) {
    ryg::Descriptor desc = counting_job(env);
    desc.pages = static_cast<uint32_t>(env.rng.range(1, 3));
    desc.levels = static_cast<uint32_t>(env.rng.range(1, 6));
    desc.repeat = static_cast<uint32_t>(env.rng.range(1, 3));
    desc.page_beats = page_lengths[env.rng.range(0, 6)];
    switch (env.rng.range(0, 3)) {
      case 0:
        desc.order = ryg::ORDER_DESCENDING;
        desc.start = 40;
        break;
      case 1:
        desc.order = ryg::ORDER_BISECTING;
        desc.start = 0;
        desc.step = static_cast<uint32_t>(env.rng.range(1, 40));
        desc.bisect_target = static_cast<uint32_t>(env.rng.range(0, 64 * desc.page_beats));
        break;
      default:
        desc.classify = env.rng.chance(0.5);
        break;
    }
    env.bench.phy.gap_probability = gaps[env.rng.range(0, 3)];
    env.bench.phy.dout_latency = static_cast<int>(env.rng.range(1, 4));
    env.bench.phy.flush_trailing_beats = static_cast<int>(env.rng.range(0, 3));

    const uint32_t reads = reads_per_page(desc) * desc.pages;
    const size_t read = static_cast<size_t>(env.rng.range(0, reads - 1));
    const std::string name = format("round %d, abort near read %zu of %u", round, read, reads);
    Case job;
    begin_case(env, job, name.c_str(), desc);
    const int64_t start = static_cast<int64_t>(first_beat(env, job, read));
    const int64_t lead = env.rng.range(-2, 2 * desc.page_beats + 24);
    const uint64_t setup = std::max<uint64_t>(env.bench.cycle, static_cast<uint64_t>(start + lead));
    run_to(env, setup, "abort SETUP");
    env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), name + ": abort refused");
    finish_case(env, job);

    // A job that posted its completion before the abort keeps every read
    const uint64_t flush = env.bench.phy.first_flush_from(setup);
    if (RYG_COMP_STATUS(job.comp_lo) == RYG_STATUS_OK) {
      env.expect(flush == 0, name + ": flush after the job had ended");
      judge(env, job, kNoFlush, log);
      continue;
    }
    env.sb.check_equal(name + ": completion status", RYG_COMP_STATUS(job.comp_lo),
                       RYG_STATUS_ABORTED);
    env.sb.check_equal(name + ": flush cycle after the SETUP cycle", flush - setup,
                       kFlushAfterAbortSetup);
    judge(env, job, flush, log);
  }
  env.bench.phy.gap_probability = 0.0;
  env.bench.phy.dout_latency = 1;
  env.bench.phy.flush_trailing_beats = 0;
  env.bench.monitors.clear();
});

// ----------------------------------------------------------------------------
// Errors right after the last beat of a read
// ----------------------------------------------------------------------------
void length_case(TestEnv& env, const char* name, size_t read, LengthFault fault,
                 uint32_t stray) {
  BeatLog log;
  watch_beats(env, log);
  Case job;
  begin_case(env, job, name, counting_job(env));
  env.bench.phy.inject_length_fault(static_cast<int>(job.first_burst + read + 1), fault, 1);
  complete_case(env, job, RYG_STATUS_PHY_LENGTH);
  env.bench.phy.inject_length_fault(-1, LengthFault::kNone);

  const PhyBurst& burst = env.bench.phy.bursts.at(job.first_burst + read + 1);
  env.expect(burst.fault_cycle != 0, format("%s: the faulty beat never came", name));
  const uint64_t flush = env.bench.phy.first_flush_from(burst.fault_cycle);
  const Judged seen = judge(env, job, flush, log);
  env.sb.check_equal(format("%s: CNT_READS growth", name), seen.reads,
                     reads_by(env, job, burst.fault_cycle - 1));
  env.sb.check_equal(format("%s: stray beats", name), counters(env).stray - job.before.stray,
                     stray);
  env.bench.monitors.clear();
}

// The PHY refuses every entry after the read, so the watchdog expires a fixed
// number of cycles after its last beat
void timeout_case(TestEnv& env, size_t read, uint32_t watchdog, bool classify) {
  const std::string name = format("timeout of %u cycles after %sread %zu", watchdog,
                                  classify ? "classified " : "", read);
  BeatLog log;
  watch_beats(env, log);
  ryg::Descriptor desc = counting_job(env);
  desc.classify = classify;
  Case job;
  begin_case(env, job, name.c_str(), desc);
  const uint64_t last = last_beat_ahead(env, job, read);
  env.sb.write(RYG_WATCHDOG, watchdog);
  env.bench.phy.cmd_ready_probability = 0.0;
  if (env.bench.cycle > last) throw TestAbort(name + ": watchdog set after the last beat");
  wait_flush(env, job, last);
  env.bench.phy.cmd_ready_probability = 1.0;
  env.sb.write(RYG_WATCHDOG, 0);
  complete_case(env, job, RYG_STATUS_PHY_TIMEOUT);
  const uint64_t flush = env.bench.phy.first_flush_from(last);
  std::printf("%s: flush %llu cycles after the last beat\n", name.c_str(),
              static_cast<unsigned long long>(flush - last));
  judge(env, job, flush, log);
  env.bench.monitors.clear();
}

TestRegistration counters_errors("counters_errors", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  // A late last flag comes on the beat after the page_beats-th, which is stray
  length_case(env, "early last flag after read 1", 1, LengthFault::kEarly, 0);
  length_case(env, "early last flag after page 0", 3, LengthFault::kEarly, 0);
  length_case(env, "late last flag after read 1", 1, LengthFault::kLate, 1);
  length_case(env, "late last flag after page 0", 3, LengthFault::kLate, 1);

  for (uint32_t watchdog = 1; watchdog <= kAlwaysCompletes - 3; ++watchdog) {
    timeout_case(env, 1, watchdog, false);
    timeout_case(env, 3, watchdog, false);
    timeout_case(env, 3, watchdog, true);
  }

  // Reference map error of page 2, fetched once page 0 has released its buffer
  BeatLog log;
  watch_beats(env, log);
  ryg::Descriptor desc = counting_job(env);
  desc.classify = true;
  desc.pages = 3;
  const uint64_t map = desc.ref_base + 2ull * desc.ref_stride;
  env.bench.mem.add_error_range(map + 64, map + 71, false, true);
  Case job;
  begin_case(env, job, "reference map error of page 2", desc);
  complete_case(env, job, RYG_STATUS_AXI_READ_ERROR);
  env.bench.mem.clear_error_ranges();
  judge(env, job, env.bench.phy.first_flush_from(job.push_cycle), log);
  env.bench.monitors.clear();
});

// ----------------------------------------------------------------------------
// Stray beats before, in and after the flush cycle
// ----------------------------------------------------------------------------
TestRegistration counters_stray("counters_stray", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  BeatLog log;
  watch_beats(env, log);

  // Between jobs every beat is stray
  {
    Counters before = counters(env);
    env.sb.write(RYG_IRQ_STATUS, RYG_IRQ_STRAY);
    env.bench.phy.send_stray_beats(3);
    env.bench.run(20);
    env.sb.check_equal("idle: CNT_STRAY growth", counters(env).stray - before.stray, 3);
    env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_STRAY, "idle: IRQ_STATUS.STRAY clear");
  }

  // Abort in a burst, with trailing beats after the flush
  {
    Case job;
    begin_case(env, job, "abort in a burst", counting_job(env));
    const uint64_t last = last_beat_ahead(env, job, 1);
    env.bench.phy.flush_trailing_beats = 3;
    const uint64_t setup = last - 30;
    run_to(env, setup, "abort SETUP");
    env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), "abort in a burst: abort refused");
    complete_case(env, job, RYG_STATUS_ABORTED);
    env.bench.phy.flush_trailing_beats = 0;
    const uint64_t flush = env.bench.phy.first_flush_from(setup);
    const Judged seen = judge(env, job, flush, log);
    env.sb.check_equal("abort in a burst: reads", seen.reads, 1);
    env.sb.check_equal("abort in a burst: beats from the cycle before the flush",
                       beats_between(log, flush - 1, flush + 8), 5);
    env.sb.check_equal("abort in a burst: stray beats", counters(env).stray - job.before.stray,
                       4);
  }

  // Abort between reads, stray beats around the flush cycle
  {
    Case job;
    begin_case(env, job, "abort between reads", counting_job(env));
    const uint64_t last = last_beat_ahead(env, job, 1);
    const uint64_t setup = last + 12;
    const uint64_t flush = setup + kFlushAfterAbortSetup;
    const std::set<uint64_t> inject = {flush - 2, flush - 1, flush, flush + 1};
    env.bench.monitors.push_back([&env, inject]() {
      if (inject.count(env.bench.cycle + 1)) env.bench.phy.send_stray_beats(1);
    });
    run_to(env, setup, "abort SETUP");
    env.expect(!env.bench.phy.in_dout(), "abort between reads: PHY in a DOUT");
    env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), "abort between reads: refused");
    complete_case(env, job, RYG_STATUS_ABORTED);
    env.bench.monitors.pop_back();
    env.sb.check_equal("abort between reads: flush cycle",
                       env.bench.phy.first_flush_from(setup), flush);
    const Judged seen = judge(env, job, flush, log);
    env.sb.check_equal("abort between reads: reads", seen.reads, 2);
    env.sb.check_equal("abort between reads: stray beats",
                       counters(env).stray - job.before.stray, 4);
  }

  // A DOUT that transfers two cycles or one cycle before the flush cycle. Its
  // first beat comes in the cycle after, so the burst has `ahead` beats up to
  // the flush cycle, of which only the one in the flush cycle is stray.
  constexpr int kTrailing = 2;
  for (uint64_t ahead = 2; ahead >= 1; --ahead) {
    const std::string name = format("DOUT %llu cycles before the flush",
                                    static_cast<unsigned long long>(ahead));
    Case job;
    begin_case(env, job, name.c_str(), counting_job(env));
    last_beat_ahead(env, job, 1);
    const size_t next = job.first_burst + 2;
    const auto& entries = env.bench.phy.entries;

    // The PHY refuses entries from the WAIT_RB after the next read's confirm
    // command, which holds the DOUT behind it
    size_t scan = entries.size();
    bool confirmed = false;
    bool holding = false;
    env.bench.monitors.push_back([&]() {
      for (; scan < entries.size() && !holding; ++scan) {
        if (entries[scan].kind == RYG_PHY_CMD && entries[scan].arg == env.profile.read_confirm)
          confirmed = true;
        if (confirmed && entries[scan].kind == RYG_PHY_WAIT_RB) holding = true;
      }
      if (holding) env.bench.phy.cmd_ready_probability = 0.0;
    });
    if (!env.bench.run_until([&]() {
          return holding && !env.bench.phy.refused_cycles.empty() &&
                 env.bench.phy.refused_cycles.back() + 1 == env.bench.cycle;
        }, kJobLimit))
      throw TestAbort(name + ": DOUT never held");
    env.bench.monitors.pop_back();
    const uint64_t setup = env.bench.cycle + 2;
    const uint64_t flush = setup + kFlushAfterAbortSetup;
    const uint64_t transfer = flush - ahead;
    env.bench.monitors.push_back([&env, transfer]() {
      if (env.bench.cycle + 1 == transfer) env.bench.phy.cmd_ready_probability = 1.0;
    });
    env.bench.phy.flush_trailing_beats = kTrailing;
    run_to(env, setup, "abort SETUP");
    env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), name + ": abort refused");
    complete_case(env, job, RYG_STATUS_ABORTED);
    env.bench.monitors.pop_back();
    env.bench.phy.flush_trailing_beats = 0;
    env.bench.phy.cmd_ready_probability = 1.0;

    if (env.bench.phy.bursts.size() <= next || entries[env.bench.phy.bursts[next].entry].cycle !=
                                                   transfer)
      throw TestAbort(name + ": the DOUT did not transfer when planned");
    env.sb.check_equal(name + ": flush cycle", env.bench.phy.first_flush_from(setup), flush);
    judge(env, job, flush, log);
    env.sb.check_equal(name + ": beats from the cycle before the flush",
                       beats_between(log, flush - 1, flush + 8), ahead + kTrailing);
    env.sb.check_equal(name + ": stray beats", counters(env).stray - job.before.stray,
                       1 + kTrailing);
  }
  env.bench.monitors.clear();
});

}  // namespace
}  // namespace tb
