// ============================================================================
// tests_abort.cpp
// Abort at each engine stage and PHY timeout in a burst
// ============================================================================

#include <algorithm>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

constexpr uint64_t kAbortIdleTarget = 32;
constexpr uint64_t kFlushAfterEvent = 8;

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
ryg::Descriptor short_job(TestEnv& env, uint32_t level) {
  ryg::Descriptor desc = env.descriptor();
  desc.level = level;
  desc.levels = 8;
  desc.step = 16;
  desc.start = -64;
  desc.page_beats = 256;
  desc.read_records = true;
  return desc;
}

// First PHY entry of the level-change template of a job, the one whose
// acceptance sets the pending restore
uint32_t change_first_byte(TestEnv& env, const ryg::Descriptor& desc) {
  const ryg::LevelEntry level = env.sb.level_entry(desc);
  const uint32_t word = env.sb.tables().templates[level.change_start & 127];
  if (((word >> 12) & 0xF) != RYG_TPL_CMD) throw TestAbort("test setup: level change must open with CMD");
  return word & 0xFF;
}

struct JobTrace {
  size_t first_entry = 0;   // first PHY entry at or after the push
  size_t first_burst = 0;
  size_t first_feature = 0;
};

JobTrace trace_from_here(TestEnv& env) {
  JobTrace trace;
  trace.first_entry = env.bench.phy.entries.size();
  trace.first_burst = env.bench.phy.bursts.size();
  trace.first_feature = env.bench.dies.features.size();
  return trace;
}

// Pending restore left by a job, from the entries the PHY accepted: set by the
// first entry of the first level change, cleared by the last entry of the
// job's own restore (the job-end template's marker)
bool restore_left(TestEnv& env, const ryg::Descriptor& desc, const JobTrace& trace) {
  const auto& entries = env.bench.phy.entries;
  const int target = static_cast<int>(desc.target);
  const uint32_t change = change_first_byte(env, desc);
  size_t start = entries.size();
  for (size_t index = trace.first_entry; index < entries.size(); ++index)
    if (entries[index].kind == RYG_PHY_TIMING && entries[index].arg == kStartMarker &&
        entries[index].target == target) {
      start = index;
      break;
    }
  bool changed = false, ended = false;
  for (size_t index = start; index < entries.size(); ++index) {
    const PhyEntry& entry = entries[index];
    if (entry.target != target) continue;
    if (entry.kind == RYG_PHY_CMD && entry.arg == change) changed = true;
    if (changed && entry.kind == RYG_PHY_TIMING && entry.arg == kEndMarker) ended = true;
  }
  return changed && !ended;
}

// The next job of the same level starts with the pending restore when one is
// left, and with no level change ahead of its start template otherwise. Only
// PHY activity after since_cycle (the flush that ended the previous job)
// counts.
void check_restore_ahead(TestEnv& env, const JobReport& next, uint64_t since_cycle, bool pending) {
  const auto& entries = env.bench.phy.entries;
  if (next.first_entry < 0) {
    env.sb.fail("next job: no start template seen");
    return;
  }
  const uint64_t start_cycle = entries[static_cast<size_t>(next.first_entry)].cycle;
  const int target = static_cast<int>(next.desc.target);
  const int index = ryg::level_table_index(next.desc.mode, next.desc.level);
  std::vector<FeatureEvent> ahead;
  for (const FeatureEvent& feature : env.bench.dies.features)
    if (feature.target == target && feature.cycle > since_cycle && feature.cycle < start_cycle)
      ahead.push_back(feature);
  if (!pending) {
    env.expect(ahead.empty(), format("next job: %zu level changes ahead of its start with no "
                                     "restore pending", ahead.size()));
    return;
  }
  env.expect(ahead.size() == 1, format("next job: %zu level changes ahead of its start, "
                                       "expected the one restore", ahead.size()));
  if (ahead.empty()) return;
  env.expect(ahead.back().level_index == index && ahead.back().offset == 0,
             format("restore set level-table entry %d to %d, expected entry %d to 0",
                    ahead.back().level_index, ahead.back().offset, index));
  bool end_template = false;
  for (size_t k = 0; k < static_cast<size_t>(next.first_entry); ++k)
    end_template = end_template ||
                   (entries[k].kind == RYG_PHY_TIMING && entries[k].arg == kEndMarker &&
                    entries[k].target == target && entries[k].cycle > ahead.back().cycle);
  env.expect(end_template, "restore without the job-end template ahead of the next job");
  std::printf("restore to offset 0 in cycle %llu, next job start in cycle %llu\n",
              static_cast<unsigned long long>(ahead.back().cycle),
              static_cast<unsigned long long>(start_cycle));
}

struct AbortFigures {
  uint64_t written = 0;
  uint64_t idle_after = 0;
  uint64_t idle_cycle = 0;
};

// ABORT, then ENGINE_BUSY polled until clear; one flush within 8 cycles
AbortFigures abort_and_measure(TestEnv& env, const char* point) {
  AbortFigures figures;
  const size_t flushes_before = env.bench.phy.flush_cycles.size();
  env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), "abort refused");
  figures.written = env.bench.cycle;
  for (int poll = 0; poll < 4000; ++poll) {
    if (!(env.status() & RYG_STATUS_ENGINE_BUSY)) {
      figures.idle_after = env.bench.cycle - figures.written;
      break;
    }
  }
  figures.idle_cycle = env.bench.cycle;
  std::printf("figure abort_%s %llu cycles (target %llu)\n", point,
              static_cast<unsigned long long>(figures.idle_after),
              static_cast<unsigned long long>(kAbortIdleTarget));
  env.expect(figures.idle_after != 0 && figures.idle_after <= kAbortIdleTarget,
             format("abort %s: ENGINE_BUSY clear %llu cycles after the write (0 is never)", point,
                    static_cast<unsigned long long>(figures.idle_after)));

  size_t flushes = 0;
  for (size_t k = flushes_before; k < env.bench.phy.flush_cycles.size(); ++k) {
    const uint64_t cycle = env.bench.phy.flush_cycles[k];
    if (cycle + 1 < figures.written) continue;
    ++flushes;
    env.expect(cycle <= figures.written + kFlushAfterEvent,
               format("abort %s: flush %llu cycles after the abort write", point,
                      static_cast<unsigned long long>(cycle + 1 - figures.written)));
  }
  env.expect(flushes == 1, format("abort %s: %zu flush cycles after the abort", point, flushes));
  return figures;
}

// AXI_BUSY clears once the outstanding bursts are done, and every burst that
// went out is whole
void wait_axi_quiet(TestEnv& env, const char* point) {
  bool quiet = false;
  for (int poll = 0; poll < 100000 && !quiet; ++poll) {
    quiet = !(env.status() & RYG_STATUS_AXI_BUSY);
    if (quiet) {
      env.expect(env.bench.mem.writes_outstanding() == 0 && env.bench.mem.reads_outstanding() == 0,
                 format("abort %s: AXI_BUSY clear with %d writes and %d reads outstanding", point,
                        env.bench.mem.writes_outstanding(), env.bench.mem.reads_outstanding()));
    } else {
      env.bench.run(8);
    }
  }
  env.expect(quiet, format("abort %s: AXI_BUSY never cleared", point));
  env.bench.run(64);
  env.expect(env.bench.mem.idle() && env.bench.mem.w_beats_open() == 0,
             format("abort %s: a write burst was left unfinished (%d W beats open)", point,
                    env.bench.mem.w_beats_open()));
}

// ----------------------------------------------------------------------------
// Abort at one point of a running job, two jobs queued behind it
// ----------------------------------------------------------------------------
enum class Point { kLevelChange, kSetClear, kLlrPass, kMapFetch, kAxiWrite };

struct PointSetup {
  const char* name;
  int mode;
  uint32_t level;
};

PointSetup point_setup(Point point) {
  switch (point) {
    case Point::kLevelChange: return {"level_change", RYG_MODE_SLC, 0};
    case Point::kSetClear: return {"set_clear", RYG_MODE_SLC, 0};
    case Point::kLlrPass: return {"llr_pass", RYG_MODE_MLC, 1};
    case Point::kMapFetch: return {"map_fetch", RYG_MODE_MLC, 1};
    default: return {"axi_write", RYG_MODE_SLC, 0};
  }
}

ryg::Descriptor running_job(TestEnv& env, Point point, uint32_t level) {
  ryg::Descriptor desc = env.descriptor();
  desc.level = level;
  desc.read_records = true;
  switch (point) {
    case Point::kLevelChange:
      desc.pages = 2;
      desc.levels = 16;
      desc.step = 8;
      desc.start = -64;
      desc.page_beats = 512;
      break;
    case Point::kSetClear:
      desc.levels = 8;
      desc.step = 16;
      desc.start = -64;
      desc.page_beats = 512;
      desc.hist_dump = true;
      break;
    case Point::kLlrPass:
      desc.classify = true;
      desc.llr = true;
      desc.levels = 64;
      desc.step = 4;
      desc.start = -128;
      desc.page_beats = 1024;
      break;
    case Point::kMapFetch:
      desc.classify = true;
      desc.llr = true;
      desc.pages = 2;
      desc.levels = 32;
      desc.step = 8;
      desc.start = -128;
      desc.page_beats = 2560;
      break;
    case Point::kAxiWrite:
      desc.pages = 3;
      desc.levels = 16;
      desc.step = 8;
      desc.start = -64;
      desc.page_beats = 1024;
      desc.hist_dump = true;
      break;
  }
  return desc;
}

void abort_at(TestEnv& env, Point point) {
  const PointSetup setup = point_setup(point);
  env.start();
  env.configure("vendor_a", setup.mode);

  // A job that completes first, so the set order and the die offset are known
  ryg::Descriptor warm = short_job(env, setup.level);
  env.run(warm);

  ryg::Descriptor desc = running_job(env, point, setup.level);
  if (desc.classify) env.write_class_maps(desc);
  const int set = env.sb.model().next_set();
  if (point == Point::kMapFetch) {
    env.bench.mem.ar_ready_probability = 0.5;
    env.bench.mem.r_valid_probability = 0.1;
    env.bench.mem.r_latency_min = 30;
    env.bench.mem.r_latency_max = 80;
  }
  if (point == Point::kAxiWrite) {
    env.bench.mem.aw_ready_probability = 0.3;
    env.bench.mem.w_ready_probability = 0.1;
    env.bench.mem.b_latency_min = 20;
    env.bench.mem.b_latency_max = 60;
  }
  const JobTrace trace = trace_from_here(env);
  const uint64_t read_bursts_before = env.bench.mem.read_bursts;
  env.sb.push(desc);
  env.sb.push(short_job(env, setup.level));
  env.sb.push(short_job(env, setup.level));
  const size_t reads_per_page = static_cast<size_t>(desc.levels) * desc.repeat;
  const uint32_t change = change_first_byte(env, desc);
  auto job_bursts = [&]() { return env.bench.phy.bursts.size() - trace.first_burst; };

  // Reach the point
  bool reached = false;
  int set_acquired = -1;
  switch (point) {
    case Point::kLevelChange: {
      // The level change ahead of read 5; the PHY then takes entries slowly so
      // that the abort lands among the SET FEATURES cycles
      size_t entries_seen = trace.first_entry;
      reached = env.bench.run_until([&]() {
        const auto& entries = env.bench.phy.entries;
        for (; entries_seen < entries.size(); ++entries_seen)
          if (job_bursts() >= 5 && entries[entries_seen].kind == RYG_PHY_CMD &&
              entries[entries_seen].arg == change)
            return true;
        return false;
      }, 2000000);
      env.bench.phy.cmd_ready_probability = 0.15;
      const size_t after = env.bench.phy.entries.size() - entries_seen;
      std::printf("abort with %zu entries of the level change accepted\n", after);
      break;
    }
    case Point::kSetClear: {
      // Right after the job has taken its set, ahead of its first DOUT
      for (int poll = 0; poll < 2000 && !reached; ++poll) {
        const uint32_t state = env.status();
        reached = (state & RYG_STATUS_JOB_ACTIVE) && set >= 0 &&
                  RYG_STATUS_SET_STATE(state, set) == RYG_SET_FILL;
      }
      reached = reached && job_bursts() == 0;
      set_acquired = 1;
      break;
    }
    case Point::kLlrPass: {
      // Every read done, then the set in DRAIN under the LLR unit
      env.bench.run_until([&]() {
        return job_bursts() >= reads_per_page && env.bench.phy.bursts.back().complete;
      }, 4000000);
      for (int poll = 0; poll < 4000 && !reached; ++poll) {
        const uint32_t state = env.status();
        reached = set >= 0 && RYG_STATUS_SET_STATE(state, set) == RYG_SET_DRAIN;
        if (!(state & RYG_STATUS_JOB_ACTIVE) || RYG_STATUS_DESC_COUNT(state) < 2) break;
      }
      break;
    }
    case Point::kMapFetch: {
      // Three map bursts in, more outstanding, no DOUT yet
      reached = env.bench.run_until([&]() {
        return env.bench.mem.read_bursts >= read_bursts_before + 3 &&
               env.bench.mem.reads_outstanding() > 0;
      }, 2000000);
      const uint32_t state = env.status();
      reached = reached && job_bursts() == 0 && set >= 0 &&
                RYG_STATUS_SET_STATE(state, set) == RYG_SET_FILL &&
                env.bench.mem.reads_outstanding() > 0;
      set_acquired = 1;
      break;
    }
    case Point::kAxiWrite: {
      // Page 0 done, a write burst part way through, the sweep running
      reached = env.bench.run_until([&]() {
        return job_bursts() > reads_per_page && job_bursts() < 2 * reads_per_page &&
               env.bench.mem.w_beats_open() > 0;
      }, 4000000);
      break;
    }
  }
  env.expect(reached, format("abort %s: the point was not reached", setup.name));
  std::printf("abort %s in cycle %llu: %zu reads of the job, %d writes and %d reads outstanding, "
              "%d W beats open\n",
              setup.name, static_cast<unsigned long long>(env.bench.cycle), job_bursts(),
              env.bench.mem.writes_outstanding(), env.bench.mem.reads_outstanding(),
              env.bench.mem.w_beats_open());

  // Abort and measure
  const AbortFigures figures = abort_and_measure(env, setup.name);
  env.bench.phy.cmd_ready_probability = 1.0;
  const uint64_t reads_at_idle = env.bench.mem.read_bursts;
  const uint64_t writes_at_idle = env.bench.mem.write_bursts;
  wait_axi_quiet(env, setup.name);
  if (point == Point::kMapFetch)
    env.expect(env.bench.mem.read_bursts <= reads_at_idle + 1,
               format("abort map_fetch: %llu read bursts sent after the engine went idle",
                      static_cast<unsigned long long>(env.bench.mem.read_bursts - reads_at_idle)));
  std::printf("after idle: %llu read and %llu write bursts\n",
              static_cast<unsigned long long>(env.bench.mem.read_bursts - reads_at_idle),
              static_cast<unsigned long long>(env.bench.mem.write_bursts - writes_at_idle));
  const size_t entries = env.bench.phy.entries.size();
  env.bench.run(500);
  env.expect(env.bench.phy.entries.size() == entries, "PHY entries after the abort");

  // Restore state as the accepted entries leave it
  const bool pending = restore_left(env, desc, trace);
  const uint32_t state = env.status();
  env.expect(((state & RYG_STATUS_RESTORE_PEND) != 0) == pending,
             format("abort %s: RESTORE_PEND is %d, the accepted entries leave it %d", setup.name,
                    (state & RYG_STATUS_RESTORE_PEND) != 0, pending));
  env.expect(!(state & (RYG_STATUS_ENGINE_BUSY | RYG_STATUS_AXI_BUSY | RYG_STATUS_JOB_ACTIVE)) &&
                 RYG_STATUS_DESC_COUNT(state) == 0,
             format("abort %s: STATUS %08x after the abort", setup.name, state));
  std::printf("restore %s after the abort, die offset %d\n", pending ? "pending" : "not pending",
              env.bench.dies[0].applied_offset(ryg::level_table_index(desc.mode, desc.level)));

  // ABORTED, then FLUSHED in queue order
  env.bench.mem.aw_ready_probability = 0.7;
  env.bench.mem.w_ready_probability = 0.8;
  env.bench.mem.ar_ready_probability = 0.7;
  env.bench.mem.r_valid_probability = 0.8;
  env.bench.mem.b_latency_min = 1;
  env.bench.mem.b_latency_max = 12;
  env.bench.mem.r_latency_min = 2;
  env.bench.mem.r_latency_max = 16;
  JobOptions aborted;
  aborted.ending = Ending::kAborted;
  aborted.readback = false;
  aborted.llr_registers = false;
  aborted.set_acquired = set_acquired;
  aborted.started = false;
  for (size_t k = trace.first_entry; k < env.bench.phy.entries.size(); ++k)
    aborted.started = aborted.started || (env.bench.phy.entries[k].kind == RYG_PHY_TIMING &&
                                          env.bench.phy.entries[k].arg == kStartMarker);
  const JobReport stopped = env.sb.finish(aborted);
  env.sb.check_equal("status of the running job", RYG_COMP_STATUS(stopped.comp_lo),
                     RYG_STATUS_ABORTED);
  JobOptions flushed;
  flushed.ending = Ending::kFlushed;
  for (int job = 0; job < 2; ++job) {
    const JobReport dropped = env.sb.finish(flushed);
    env.sb.check_equal("status of a queued job", RYG_COMP_STATUS(dropped.comp_lo),
                       RYG_STATUS_FLUSHED);
  }
  env.expect(!(env.status() & RYG_STATUS_COMP_VALID), "completions left over");

  // The next job of the same level
  ryg::Descriptor next = running_job(env, point, setup.level);
  if (next.classify) env.write_class_maps(next);
  const JobReport report = env.run(next);
  check_restore_ahead(env, report, env.bench.phy.first_flush_from(figures.written - 1), pending);
  env.sb.check_equal("status of the next job", RYG_COMP_STATUS(report.comp_lo), RYG_STATUS_OK);
  std::printf("abort written in cycle %llu, engine idle by cycle %llu\n",
              static_cast<unsigned long long>(figures.written),
              static_cast<unsigned long long>(figures.idle_cycle));
}

TestRegistration abort_level_change("abort_level_change", [](TestEnv& env) {
  abort_at(env, Point::kLevelChange);
});
TestRegistration abort_set_clear("abort_set_clear", [](TestEnv& env) {
  abort_at(env, Point::kSetClear);
});
TestRegistration abort_llr_pass("abort_llr_pass", [](TestEnv& env) {
  abort_at(env, Point::kLlrPass);
});
TestRegistration abort_map_fetch("abort_map_fetch", [](TestEnv& env) {
  abort_at(env, Point::kMapFetch);
});
TestRegistration abort_axi_write("abort_axi_write", [](TestEnv& env) {
  abort_at(env, Point::kAxiWrite);
});

// ----------------------------------------------------------------------------
// The PHY stops in the middle of a DOUT and the watchdog expires
// ----------------------------------------------------------------------------
TestRegistration phy_timeout_in_burst("phy_timeout_in_burst", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr uint32_t kWatchdog = 200;
  constexpr int kBeatsSent = 1000;
  env.sb.write(RYG_WATCHDOG, kWatchdog);
  env.sb.command(RYG_CMD_CLEAR_COUNTERS);

  ryg::Descriptor desc = env.descriptor();
  desc.pages = 2;
  desc.levels = 8;
  desc.step = 16;
  desc.start = -64;
  desc.page_beats = 2048;
  desc.read_records = true;
  desc.hist_dump = true;
  const size_t stalled = env.bench.phy.bursts.size() + 11;
  env.bench.phy.stall_burst(static_cast<int>(stalled), kBeatsSent);
  env.sb.push(desc);
  env.sb.push(short_job(env, 0));
  JobOptions options;
  options.ending = Ending::kFailed;
  options.failed_status = RYG_STATUS_PHY_TIMEOUT;
  const JobReport report = env.sb.finish(options);
  env.sb.check_equal("status", RYG_COMP_STATUS(report.comp_lo), RYG_STATUS_PHY_TIMEOUT);

  // The flush follows the expiry, WATCHDOG cycles after the last beat, within
  // the specification's 8 cycles
  const PhyBurst& burst = env.bench.phy.bursts.at(stalled);
  env.sb.check_equal("beats of the stalled burst", burst.beats.size(), kBeatsSent);
  const uint64_t expiry = burst.last_cycle + kWatchdog;
  uint64_t flush = 0;
  for (uint64_t cycle : env.bench.phy.flush_cycles)
    if (cycle > burst.last_cycle && !flush) flush = cycle;
  std::printf("last beat in cycle %llu, watchdog expiry in cycle %llu, flush in cycle %llu\n",
              static_cast<unsigned long long>(burst.last_cycle),
              static_cast<unsigned long long>(expiry), static_cast<unsigned long long>(flush));
  std::printf("figure timeout_flush_after_expiry %lld cycles (target 8)\n",
              static_cast<long long>(flush) - static_cast<long long>(expiry));
  env.expect(flush >= expiry && flush <= expiry + kFlushAfterEvent,
             format("flush in cycle %llu, watchdog expiry in cycle %llu",
                    static_cast<unsigned long long>(flush),
                    static_cast<unsigned long long>(expiry)));
  env.expect(burst.flushed, "the stalled burst was not flushed");
  env.expect(!(env.status() & RYG_STATUS_HALTED), "queue halted after a timeout in a sweep");

  // The queued job runs on with the left restore first
  const JobReport queued = env.sb.finish();
  check_restore_ahead(env, queued, flush, true);
  env.sb.write(RYG_WATCHDOG, 0);
  ryg::Descriptor next = desc;
  next.job_id = env.next_job_id++;
  next.result_base = env.result_area(next.job_id);
  const uint64_t before_next = env.bench.cycle;
  const JobReport last = env.run(next);
  check_restore_ahead(env, last, before_next, false);
});

// ----------------------------------------------------------------------------
// Abort with every queue full during a class-map fetch, then a classified job
// ----------------------------------------------------------------------------
TestRegistration abort_full_map_fetch("abort_full_map_fetch", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_MLC);
  constexpr uint32_t kLevel = 1;

  // Seven completions left unpopped
  for (int job = 0; job < 7; ++job) {
    ryg::Descriptor desc = short_job(env, kLevel);
    desc.levels = 2;
    env.sb.push(desc);
    env.bench.run_until([&]() { return !(env.status() & RYG_STATUS_JOB_ACTIVE); }, 200000);
  }
  env.sb.check_equal("COMP_COUNT", RYG_STATUS_COMP_COUNT(env.status()), 7);

  // The running job's maps mark every cell as class other, so any of its
  // beats that reached a later job's map would move cells out of A and B
  ryg::Descriptor running = env.descriptor();
  running.level = kLevel;
  running.classify = true;
  running.llr = true;
  running.hist_dump = true;
  running.read_records = true;
  running.pages = 2;
  running.levels = 32;
  running.step = 8;
  running.start = -128;
  running.page_beats = 2560;
  for (uint32_t page = 0; page < running.pages; ++page)
    env.bench.mem.write_block(running.ref_base + static_cast<uint64_t>(page) * running.ref_stride,
                              std::vector<uint64_t>(2ull * running.page_beats, ~0ull));
  env.bench.mem.ar_ready_probability = 0.5;
  env.bench.mem.r_valid_probability = 0.02;
  env.bench.mem.r_latency_min = 30;
  env.bench.mem.r_latency_max = 80;
  const JobTrace trace = trace_from_here(env);
  const uint64_t read_bursts_before = env.bench.mem.read_bursts;
  env.sb.push(running);
  for (int job = 0; job < 8; ++job) env.sb.push(short_job(env, kLevel));
  const uint32_t full = env.status();
  env.expect(full & RYG_STATUS_QUEUE_FULL, format("QUEUE_FULL clear, STATUS %08x", full));
  env.sb.check_equal("DESC_COUNT", RYG_STATUS_DESC_COUNT(full), 8);
  env.sb.push(short_job(env, kLevel), true);

  // Map bursts outstanding, part of their beats delivered
  bool reached = env.bench.run_until([&]() {
    return env.bench.mem.read_bursts >= read_bursts_before + 4;
  }, 1000000);
  env.bench.run(300);
  const uint32_t before = env.status();
  reached = reached && env.bench.mem.reads_outstanding() > 0 &&
            env.bench.phy.bursts.size() == trace.first_burst &&
            (RYG_STATUS_SET_STATE(before, 0) == RYG_SET_FILL ||
             RYG_STATUS_SET_STATE(before, 1) == RYG_SET_FILL);
  env.expect(reached, "abort full_map_fetch: the point was not reached");
  std::printf("abort full_map_fetch in cycle %llu: %d map bursts outstanding, %llu sent, "
              "%zu DOUTs, STATUS %08x\n",
              static_cast<unsigned long long>(env.bench.cycle), env.bench.mem.reads_outstanding(),
              static_cast<unsigned long long>(env.bench.mem.read_bursts - read_bursts_before),
              env.bench.phy.bursts.size() - trace.first_burst, before);

  const AbortFigures figures = abort_and_measure(env, "full_map_fetch");
  const uint64_t reads_at_idle = env.bench.mem.read_bursts;

  // Sixteen completions in queue order
  JobOptions quiet;
  quiet.readback = false;
  for (int job = 0; job < 7; ++job) env.sb.finish(quiet);
  JobOptions aborted;
  aborted.ending = Ending::kAborted;
  aborted.readback = false;
  aborted.llr_registers = false;
  aborted.set_acquired = 1;
  aborted.started = false;
  for (size_t k = trace.first_entry; k < env.bench.phy.entries.size(); ++k)
    aborted.started = aborted.started || (env.bench.phy.entries[k].kind == RYG_PHY_TIMING &&
                                          env.bench.phy.entries[k].arg == kStartMarker);
  const JobReport stopped = env.sb.finish(aborted);
  env.sb.check_equal("status of the running job", RYG_COMP_STATUS(stopped.comp_lo),
                     RYG_STATUS_ABORTED);
  JobOptions flushed;
  flushed.ending = Ending::kFlushed;
  for (int job = 0; job < 8; ++job) {
    const JobReport dropped = env.sb.finish(flushed);
    env.sb.check_equal("status of a queued job", RYG_COMP_STATUS(dropped.comp_lo),
                       RYG_STATUS_FLUSHED);
  }
  env.expect(!(env.status() & RYG_STATUS_COMP_VALID), "completions left over");
  env.expect(env.bench.mem.read_bursts <= reads_at_idle + 1,
             format("abort full_map_fetch: %llu read bursts sent after the engine went idle",
                    static_cast<unsigned long long>(env.bench.mem.read_bursts - reads_at_idle)));
  const bool pending = restore_left(env, running, trace);
  env.expect(((env.status() & RYG_STATUS_RESTORE_PEND) != 0) == pending,
             format("RESTORE_PEND differs from the accepted entries, which leave it %d", pending));

  // A classified job of the same level while orphan beats may still arrive
  ryg::Descriptor next = env.descriptor();
  next.level = kLevel;
  next.classify = true;
  next.llr = true;
  next.hist_dump = true;
  next.read_records = true;
  next.pages = 2;
  next.levels = 32;
  next.step = 8;
  next.start = -128;
  next.page_beats = 2560;
  env.write_class_maps(next);
  env.sb.push(next);
  std::printf("push of the next job with %d orphan map bursts outstanding\n",
              env.bench.mem.reads_outstanding());
  env.bench.mem.ar_ready_probability = 0.7;
  env.bench.mem.r_valid_probability = 0.8;
  env.bench.mem.r_latency_min = 2;
  env.bench.mem.r_latency_max = 16;
  const JobReport report = env.sb.finish();
  env.sb.check_equal("status of the next job", RYG_COMP_STATUS(report.comp_lo), RYG_STATUS_OK);
  check_restore_ahead(env, report, env.bench.phy.first_flush_from(figures.written - 1), pending);
});

}  // namespace
}  // namespace tb
