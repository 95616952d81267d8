// ============================================================================
// tests_error.cpp
// Rejected descriptors, PHY and AXI errors, abort and reset
// ============================================================================

#include <algorithm>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

ryg::Descriptor short_job(TestEnv& env) {
  ryg::Descriptor desc = env.descriptor();
  desc.levels = 8;
  desc.step = 16;
  desc.start = -64;
  desc.page_beats = 256;
  desc.read_records = true;
  return desc;
}

// ----------------------------------------------------------------------------
// Descriptor checks
// ----------------------------------------------------------------------------
TestRegistration invalid_descriptors("invalid_descriptors", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_MLC);

  using Edit = void (*)(ryg::Descriptor&);
  const std::pair<const char*, Edit> cases[] = {
      {"level beyond the mode", [](ryg::Descriptor& d) { d.level = 3; }},
      {"SLC level 1", [](ryg::Descriptor& d) { d.mode = 0; d.level = 1; }},
      {"order 3", [](ryg::Descriptor& d) { d.order = 3; }},
      {"zero pages", [](ryg::Descriptor& d) { d.pages = 0; }},
      {"zero page_beats", [](ryg::Descriptor& d) { d.page_beats = 0; }},
      {"2561 page_beats", [](ryg::Descriptor& d) { d.page_beats = 2561; }},
      {"zero levels", [](ryg::Descriptor& d) { d.levels = 0; }},
      {"zero repeat", [](ryg::Descriptor& d) { d.repeat = 0; }},
      {"17 repeats", [](ryg::Descriptor& d) { d.repeat = 17; }},
      {"zero step", [](ryg::Descriptor& d) { d.step = 0; }},
      {"window past the page", [](ryg::Descriptor& d) { d.window = true; d.window_start = d.page_beats - 255; }},
      {"llr without classify", [](ryg::Descriptor& d) { d.llr = true; }},
      {"bisect with window", [](ryg::Descriptor& d) { d.order = 2; d.window = true; d.window_start = 0; }},
      {"bisect with dump", [](ryg::Descriptor& d) { d.order = 2; d.hist_dump = true; }},
      {"bisect with classify", [](ryg::Descriptor& d) { d.order = 2; d.classify = true; }},
      {"bisect with llr", [](ryg::Descriptor& d) { d.order = 2; d.classify = true; d.llr = true; }},
      {"bisect with hold", [](ryg::Descriptor& d) { d.order = 2; d.hold = true; }},
      {"result_base unaligned", [](ryg::Descriptor& d) { d.result_base += 4; }},
      {"ref_base unaligned", [](ryg::Descriptor& d) { d.classify = true; d.ref_base += 2; }},
      {"ref_stride unaligned", [](ryg::Descriptor& d) { d.classify = true; d.ref_stride += 1; }},
  };

  for (const auto& entry : cases) {
    ryg::Descriptor desc = short_job(env);
    entry.second(desc);
    env.expect(!env.sb.model().descriptor_valid(desc, env.sb.level_entry(desc)),
               format("%s: the model accepts it", entry.first));
    const size_t entries = env.bench.phy.entries.size();
    const size_t writes = env.bench.mem.write_log.size();
    const uint64_t reads = env.bench.mem.read_bursts;
    env.sb.push(desc);
    const JobReport report = env.sb.finish();
    env.expect(RYG_COMP_STATUS(report.comp_lo) == RYG_STATUS_INVALID_DESCRIPTOR,
               format("%s: not rejected", entry.first));
    env.expect(env.bench.phy.entries.size() == entries && env.bench.mem.write_log.size() == writes &&
                   env.bench.mem.read_bursts == reads,
               format("%s: PHY or AXI activity", entry.first));
  }

  // A window that just fits, and a job after all the rejects
  ryg::Descriptor desc = short_job(env);
  desc.window = true;
  desc.window_start = 0;
  env.run(desc);
});

// ----------------------------------------------------------------------------
// Register access errors
// ----------------------------------------------------------------------------
TestRegistration register_errors("register_errors", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  ApbDriver& apb = env.bench.apb;
  bool error = false;

  // Unmapped, unaligned, strobes, read-only, CMD rules
  apb.read(0x001C, &error);
  env.expect(error, "unmapped read without PSLVERR");
  apb.read(0x0102, &error);
  env.expect(error, "unaligned read without PSLVERR");
  env.expect(apb.write(RYG_DESC(0), 0x1234, 0x3), "partial strobe write without PSLVERR");
  env.expect(env.sb.read(RYG_DESC(0)) != 0x1234, "partial strobe write took effect");
  env.expect(apb.write(RYG_ID, 0), "write of ID without PSLVERR");
  env.expect(apb.write(RYG_STATUS, 0), "write of STATUS without PSLVERR");
  env.expect(apb.write(RYG_CMD, RYG_CMD_POP | RYG_CMD_RESUME), "two CMD bits without PSLVERR");
  env.sb.check_equal("CMD", env.sb.read(RYG_CMD), 0);
  env.expect(!apb.write(RYG_CMD, 0), "CMD write of zero refused");
  env.expect(!apb.write(RYG_CMD, RYG_CMD_ABORT), "abort while idle refused");
  env.bench.run(50);
  env.expect(!(env.status() & RYG_STATUS_COMP_VALID), "abort while idle posted a completion");
  env.sb.release_set(0);
  env.sb.release_set(1);
  env.sb.check_equal("set states after releases of FREE sets", env.status() >> 24, 0);

  // Table writes while a job is active are refused
  ryg::Descriptor desc = short_job(env);
  desc.levels = 64;
  desc.step = 2;
  desc.page_beats = 1024;
  env.sb.push(desc);
  env.expect(apb.write(RYG_TEMPLATE(127), 0x1000), "template write during a job accepted");
  env.expect(apb.write(RYG_LEVEL_W0(25), 0), "level write during a job accepted");
  env.sb.finish();
  env.sb.check_equal("TEMPLATE[127]", env.sb.read(RYG_TEMPLATE(127)),
                     env.sb.tables().templates[127]);

  // Queue overflow
  env.sb.write(RYG_IRQ_MASK, RYG_IRQ_OVERFLOW);
  desc = short_job(env);
  desc.levels = 200;
  desc.step = 1;
  desc.start = -100;
  desc.page_beats = 2048;
  env.sb.push(desc);
  for (int queued = 0; queued < 8; ++queued) env.sb.push(short_job(env));
  env.expect(env.status() & RYG_STATUS_QUEUE_FULL, "QUEUE_FULL clear with 8 queued");
  ryg::Descriptor refused = short_job(env);
  env.sb.push(refused, true);
  env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_OVERFLOW, "OVERFLOW not set");
  env.expect(env.bench.irq, "irq low with OVERFLOW unmasked");
  env.sb.write(RYG_IRQ_STATUS, RYG_IRQ_OVERFLOW);
  env.expect(!(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_OVERFLOW), "OVERFLOW not cleared");
  JobOptions quiet;
  quiet.readback = false;
  for (int job = 0; job < 9; ++job) env.sb.finish(job == 8 ? JobOptions() : quiet);
});

// ----------------------------------------------------------------------------
// PHY timeout with the die stuck busy
// ----------------------------------------------------------------------------
TestRegistration phy_timeout("phy_timeout", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.sb.write(RYG_WATCHDOG, 400);

  ryg::Descriptor desc = short_job(env);
  desc.pages = 2;
  desc.levels = 6;
  const size_t reads_before = env.bench.dies.reads.size();
  uint64_t stuck_at = 0;
  env.bench.monitors.push_back([&]() {
    if (!stuck_at && env.bench.dies.reads.size() >= reads_before + 9) {
      env.bench.dies[0].set_rb_stuck(true);
      stuck_at = env.bench.cycle;
    }
  });
  env.sb.push(desc);
  JobOptions options;
  options.ending = Ending::kFailed;
  options.failed_status = RYG_STATUS_PHY_TIMEOUT;
  const JobReport report = env.sb.finish(options);
  env.bench.monitors.clear();
  env.bench.dies[0].set_rb_stuck(false);
  std::printf("stuck at cycle %llu\n", static_cast<unsigned long long>(stuck_at));
  env.expect(stuck_at != 0, "the die never got stuck");
  env.expect(RYG_COMP_STATUS(report.comp_lo) == RYG_STATUS_PHY_TIMEOUT, "no PHY_TIMEOUT");

  // The next job starts with the restore of the level left behind
  const size_t features = env.bench.dies.features.size();
  env.run(short_job(env));
  bool restored = false;
  for (size_t index = features; index < env.bench.dies.features.size() && !restored; ++index)
    restored = env.bench.dies.features[index].offset == 0;
  env.expect(restored, "no restore to offset 0 before the next job");
});

// ----------------------------------------------------------------------------
// Completion slots refuse a push before the queue is full
// ----------------------------------------------------------------------------
TestRegistration completion_slots("completion_slots", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  // Nine completions left unpopped, one job running and six queued
  for (int job = 0; job < 9; ++job) {
    ryg::Descriptor desc = short_job(env);
    desc.levels = 1;
    env.sb.push(desc);
    env.bench.run_until([&]() { return !(env.status() & RYG_STATUS_JOB_ACTIVE); }, 200000);
  }
  ryg::Descriptor running = short_job(env);
  running.levels = 100;
  running.step = 1;
  running.page_beats = 2048;
  env.sb.push(running);
  for (int job = 0; job < 6; ++job) env.sb.push(short_job(env));

  const uint32_t state = env.status();
  env.sb.check_equal("DESC_COUNT", RYG_STATUS_DESC_COUNT(state), 6);
  env.expect(state & RYG_STATUS_QUEUE_FULL, "QUEUE_FULL clear with 16 slots taken");
  env.sb.push(short_job(env), true);
  env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_OVERFLOW, "OVERFLOW not set");

  // A pop frees a slot for one more push
  JobOptions quiet;
  quiet.readback = false;
  env.sb.finish(quiet);
  env.sb.push(short_job(env));
  for (int job = 0; job < 16; ++job) env.sb.finish(job == 15 ? JobOptions() : quiet);
});

// ----------------------------------------------------------------------------
// Restore timeout halts the queue
// ----------------------------------------------------------------------------
void stick_after_reads(TestEnv& env, size_t reads) {
  const size_t target = env.bench.dies.reads.size() + reads;
  env.bench.monitors.push_back([&env, target]() {
    if (env.bench.dies.reads.size() >= target) env.bench.dies[0].set_rb_stuck(true);
  });
}

TestRegistration restore_timeout("restore_timeout", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.sb.write(RYG_WATCHDOG, 300);
  env.sb.write(RYG_IRQ_MASK, RYG_IRQ_HALTED);

  // A sweep times out and leaves its restore pending
  ryg::Descriptor desc = short_job(env);
  stick_after_reads(env, 3);
  env.sb.push(desc);
  JobOptions failed;
  failed.ending = Ending::kFailed;
  failed.failed_status = RYG_STATUS_PHY_TIMEOUT;
  env.sb.finish(failed);
  env.bench.monitors.clear();
  env.expect(env.status() & RYG_STATUS_RESTORE_PEND, "RESTORE_PEND clear after a timeout");
  env.expect(env.bench.apb.write(RYG_TEMPLATE(127), 0x1000),
             "template write accepted with a restore pending");

  // The next job's restore times out on the stuck ready/busy line
  ryg::Descriptor search = short_job(env);
  search.order = ryg::ORDER_BISECTING;
  search.start = 0;
  search.bisect_target = 100;
  env.sb.push(search);
  JobOptions halted = failed;
  halted.started = false;
  env.sb.finish(halted);
  const uint32_t state = env.status();
  env.expect((state & RYG_STATUS_HALTED) && (state & RYG_STATUS_RESTORE_PEND),
             format("STATUS %08x after a restore timeout", state));
  env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_HALTED, "IRQ_STATUS.HALTED clear");
  env.expect(env.bench.irq, "irq low with HALTED unmasked");

  // A job pushed while halted waits for RESUME
  ryg::Descriptor next = short_job(env);
  env.sb.push(next);
  const size_t entries = env.bench.phy.entries.size();
  env.bench.run(3000);
  env.expect(env.bench.phy.entries.size() == entries, "PHY entries while halted");
  env.sb.check_equal("DESC_COUNT while halted", RYG_STATUS_DESC_COUNT(env.status()), 1);

  env.bench.dies[0].set_rb_stuck(false);
  const size_t features = env.bench.dies.features.size();
  env.sb.command(RYG_CMD_RESUME);
  env.sb.finish();
  bool restored = false;
  for (size_t index = features; index < env.bench.dies.features.size() && !restored; ++index)
    restored = env.bench.dies.features[index].offset == 0;
  env.expect(restored, "no restore to offset 0 after RESUME");
  const uint32_t after = env.status();
  env.expect(!(after & (RYG_STATUS_HALTED | RYG_STATUS_RESTORE_PEND)),
             format("STATUS %08x after the resumed job", after));
});

// ----------------------------------------------------------------------------
// DISCARD_RESTORE drops the pending restore
// ----------------------------------------------------------------------------
TestRegistration discard_restore("discard_restore", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.sb.write(RYG_WATCHDOG, 300);

  stick_after_reads(env, 5);
  env.sb.push(short_job(env));
  JobOptions failed;
  failed.ending = Ending::kFailed;
  failed.failed_status = RYG_STATUS_PHY_TIMEOUT;
  env.sb.finish(failed);
  env.bench.monitors.clear();
  env.bench.dies[0].set_rb_stuck(false);
  env.expect(env.status() & RYG_STATUS_RESTORE_PEND, "RESTORE_PEND clear after a timeout");

  env.sb.command(RYG_CMD_DISCARD_RESTORE);
  env.expect(!(env.status() & RYG_STATUS_RESTORE_PEND), "RESTORE_PEND set after the discard");
  env.configure("vendor_a", RYG_MODE_SLC);

  // The next job runs no restore ahead of its own start
  const size_t features = env.bench.dies.features.size();
  const size_t entries = env.bench.phy.entries.size();
  env.run(short_job(env));
  uint64_t start_cycle = 0;
  for (size_t index = entries; index < env.bench.phy.entries.size() && !start_cycle; ++index)
    if (env.bench.phy.entries[index].kind == RYG_PHY_TIMING &&
        env.bench.phy.entries[index].arg == kStartMarker)
      start_cycle = env.bench.phy.entries[index].cycle;
  size_t early = 0;
  for (size_t index = features; index < env.bench.dies.features.size(); ++index)
    early += env.bench.dies.features[index].cycle < start_cycle;
  env.expect(start_cycle != 0 && early == 0,
             format("%zu level changes ahead of the job start after a discard", early));
});

// ----------------------------------------------------------------------------
// Stray beats and interrupts
// ----------------------------------------------------------------------------
TestRegistration stray_and_irq("stray_and_irq", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.sb.command(RYG_CMD_CLEAR_COUNTERS);
  env.sb.write(RYG_IRQ_MASK, RYG_IRQ_STRAY);
  env.expect(!env.bench.irq, "irq high before any event");

  env.bench.phy.send_stray_beats(5);
  env.bench.run(40);
  env.sb.check_equal("CNT_STRAY", env.sb.read(RYG_CNT_STRAY), 5);
  env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_STRAY, "IRQ_STATUS.STRAY clear");
  env.expect(env.bench.irq, "irq low with STRAY unmasked");
  env.sb.write(RYG_IRQ_STATUS, RYG_IRQ_STRAY);
  env.bench.run(2);
  env.expect(!env.bench.irq, "irq high after the clear");

  // Completion interrupt of a job
  env.sb.write(RYG_IRQ_MASK, RYG_IRQ_COMPLETION);
  env.sb.push(short_job(env));
  env.expect(env.bench.run_until([&]() { return env.bench.irq; }, 400000),
             "no completion interrupt");
  env.sb.finish();
  env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_COMPLETION, "IRQ_STATUS.COMPLETION clear");
  env.sb.write(RYG_IRQ_STATUS, RYG_IRQ_COMPLETION);
  env.bench.run(2);
  env.expect(!env.bench.irq, "irq high after the clear");
  env.sb.check_equal("CNT_STRAY after the job", env.sb.read(RYG_CNT_STRAY), 5);
});

// ----------------------------------------------------------------------------
// PHY length errors
// ----------------------------------------------------------------------------
void length_error(TestEnv& env, LengthFault fault) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.sb.command(RYG_CMD_CLEAR_COUNTERS);

  ryg::Descriptor desc = short_job(env);
  desc.pages = 2;
  const size_t faulty = env.bench.phy.bursts.size() + 10;
  env.bench.phy.inject_length_fault(static_cast<int>(faulty), fault, 100);
  env.sb.push(desc);
  JobOptions options;
  options.ending = Ending::kFailed;
  options.failed_status = RYG_STATUS_PHY_LENGTH;
  env.sb.finish(options);

  // The flush follows the faulty beat within the specification's 8 cycles
  const PhyBurst& burst = env.bench.phy.bursts.at(faulty);
  uint64_t flush = 0;
  for (uint64_t cycle : env.bench.phy.flush_cycles)
    if (cycle >= burst.fault_cycle && !flush) flush = cycle;
  std::printf("faulty beat in cycle %llu, flush in cycle %llu\n",
              static_cast<unsigned long long>(burst.fault_cycle),
              static_cast<unsigned long long>(flush));
  env.expect(burst.fault_cycle != 0, "the faulty beat was never delivered");
  env.expect(flush != 0 && flush <= burst.fault_cycle + 8,
             format("flush in cycle %llu, faulty beat in cycle %llu",
                    static_cast<unsigned long long>(flush),
                    static_cast<unsigned long long>(burst.fault_cycle)));
  std::printf("CNT_STRAY %u, stray beats sent %llu\n", env.sb.read(RYG_CNT_STRAY),
              static_cast<unsigned long long>(env.bench.phy.stray_beats_sent));
  env.run(short_job(env));
}

TestRegistration phy_length_early("phy_length_early", [](TestEnv& env) {
  length_error(env, LengthFault::kEarly);
});
TestRegistration phy_length_late("phy_length_late", [](TestEnv& env) {
  length_error(env, LengthFault::kLate);
});

// ----------------------------------------------------------------------------
// AXI errors
// ----------------------------------------------------------------------------
TestRegistration axi_write_error("axi_write_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  ryg::Descriptor desc = short_job(env);
  desc.pages = 2;
  desc.hist_dump = true;
  const uint64_t record = desc.result_base + RYG_MEM_PAGE_BLOCKS + RYG_MEM_RECORD_BYTES * 3;
  env.bench.mem.add_error_range(record, record + 63, true, false);
  JobOptions options;
  options.failed_status = RYG_STATUS_AXI_WRITE_ERROR;
  env.sb.push(desc);
  env.sb.finish(options);
  env.expect(!env.bench.mem.error_responses.empty(), "no SLVERR response was given");
  if (!env.bench.mem.error_responses.empty())
    std::printf("SLVERR response in cycle %llu, job record written in cycle %llu\n",
                static_cast<unsigned long long>(env.bench.mem.error_responses.front()),
                static_cast<unsigned long long>(env.bench.mem.write_cycle(desc.result_base)));
  env.bench.mem.clear_error_ranges();
  env.run(short_job(env));
});

TestRegistration axi_read_error("axi_read_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  ryg::Descriptor desc = short_job(env);
  desc.pages = 3;
  desc.classify = true;
  env.write_class_maps(desc);
  const uint64_t map = desc.ref_base + 2ull * desc.ref_stride;
  env.bench.mem.add_error_range(map + 128, map + 135, false, true);
  JobOptions options;
  options.ending = Ending::kFailed;
  options.failed_status = RYG_STATUS_AXI_READ_ERROR;
  env.sb.push(desc);
  env.sb.finish(options);
  env.bench.mem.clear_error_ranges();
  env.run(short_job(env));
});

// ----------------------------------------------------------------------------
// Abort in a DOUT with every queue full
// ----------------------------------------------------------------------------
TestRegistration abort_full("abort_full", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  // Seven completions left unpopped
  for (int job = 0; job < 7; ++job) {
    ryg::Descriptor desc = short_job(env);
    desc.levels = 2;
    env.sb.push(desc);
    env.bench.run_until([&]() { return !(env.status() & RYG_STATUS_JOB_ACTIVE); }, 200000);
  }

  env.sb.check_equal("COMP_COUNT", RYG_STATUS_COMP_COUNT(env.status()), 7);

  // A long job and eight queued ones fill the queue and the completion slots
  ryg::Descriptor running = env.descriptor();
  running.levels = 64;
  running.step = 3;
  running.page_beats = 2560;
  running.read_records = true;
  running.hist_dump = true;
  env.sb.push(running);
  for (int job = 0; job < 8; ++job) env.sb.push(short_job(env));
  const uint32_t full = env.status();
  env.expect(full & RYG_STATUS_QUEUE_FULL, "QUEUE_FULL clear");
  env.sb.push(short_job(env), true);

  // Abort in the middle of a burst
  env.bench.run_until([&]() {
    return env.bench.phy.bursts.size() > 2 && env.bench.phy.in_dout() &&
           env.bench.phy.burst_beats_sent() > 1000;
  }, 1000000);
  env.expect(env.bench.phy.in_dout(), "no DOUT in progress at the abort");
  env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), "abort refused");
  const uint64_t written = env.bench.cycle;
  uint64_t idle_after = 0;
  for (int poll = 0; poll < 64; ++poll) {
    if (!(env.status() & RYG_STATUS_ENGINE_BUSY)) {
      idle_after = env.bench.cycle - written;
      break;
    }
  }
  std::printf("figure abort_to_idle %llu cycles (target 32)\n",
              static_cast<unsigned long long>(idle_after));
  env.expect(idle_after != 0 && idle_after <= 32,
             format("ENGINE_BUSY still set %llu cycles after the abort",
                    static_cast<unsigned long long>(idle_after)));

  // One flush within 8 cycles of the abort write, then no PHY traffic
  size_t flushes = 0;
  for (uint64_t cycle : env.bench.phy.flush_cycles)
    if (cycle + 1 >= written) {
      ++flushes;
      env.expect(cycle <= written + 8, format("flush %llu cycles after the abort write",
                                              static_cast<unsigned long long>(cycle + 1 - written)));
    }
  env.expect(flushes == 1, format("%zu flush cycles after the abort", flushes));
  const size_t entries = env.bench.phy.entries.size();
  env.bench.run(2000);
  env.expect(env.bench.phy.entries.size() == entries, "PHY entries after the abort");

  // Completions in queue order
  JobOptions quiet;
  quiet.readback = false;
  for (int job = 0; job < 7; ++job) env.sb.finish(quiet);
  JobOptions aborted;
  aborted.ending = Ending::kAborted;
  aborted.readback = false;
  env.sb.finish(aborted);
  JobOptions flushed;
  flushed.ending = Ending::kFlushed;
  for (int job = 0; job < 8; ++job) env.sb.finish(flushed);
  env.expect(!(env.status() & RYG_STATUS_COMP_VALID), "completions left over");

  // The queue runs again, starting with the restore
  env.run(short_job(env));
});

// ----------------------------------------------------------------------------
// rst_n alone in mid-traffic
// ----------------------------------------------------------------------------
void reset_in_traffic(TestEnv& env, bool in_axi_burst) {
  env.bench.strict_reset_exit = true;
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  ryg::Descriptor desc = env.descriptor();
  desc.levels = 32;
  desc.step = 8;
  desc.pages = 2;
  desc.page_beats = 2560;
  desc.read_records = true;
  desc.window = true;
  desc.window_start = 10;
  env.sb.push(desc);
  env.sb.allow_writes(desc.result_base, desc.result_base + 0x1000000 - 1);

  bool hit = false;
  if (in_axi_burst) {
    hit = env.bench.run_until([&]() {
      return env.bench.mem.writes_outstanding() > 0 && env.bench.phy.bursts.size() > 3;
    }, 2000000);
  } else {
    hit = env.bench.run_until([&]() {
      return env.bench.phy.in_dout() && env.bench.phy.burst_beats_sent() > 700;
    }, 2000000);
  }
  env.expect(hit, "traffic point not reached");

  // Reset alone; the PHY and dies run on
  std::printf("reset with DOUT %s, %d write bursts outstanding\n",
              env.bench.phy.in_dout() ? "running" : "idle", env.bench.mem.writes_outstanding());
  env.bench.set_reset(true);
  env.bench.run(3);
  env.bench.set_reset(false);

  // APB read in the first cycle after the release
  bool error = true;
  const uint64_t released = env.bench.cycle;
  const uint32_t id = env.bench.apb.read(RYG_ID, &error);
  env.expect(id == RYG_ID_VALUE && !error, format("first read after reset gave %08x", id));
  std::printf("first access after reset took %llu cycles\n",
              static_cast<unsigned long long>(env.bench.cycle - released));
  env.sb.note_block_reset();

  // Registers and tables are back at reset, and no completion is left
  const uint32_t state = env.status();
  env.expect((state & 0x0FFFFF7F) == 0, format("STATUS %08x after reset", state));
  env.sb.check_equal("TEMPLATE[3]", env.sb.read(RYG_TEMPLATE(3)), 0);

  // Software returns the level to offset 0, then runs on
  env.configure("vendor_a", RYG_MODE_SLC);
  env.bench.run(200);
  ryg::Descriptor next = env.descriptor();
  next.levels = 16;
  next.step = 4;
  next.page_beats = 1024;
  next.read_records = true;
  next.hist_dump = true;
  env.run(next);
}

TestRegistration reset_in_dout("reset_in_dout", [](TestEnv& env) { reset_in_traffic(env, false); });
TestRegistration reset_in_axi("reset_in_axi", [](TestEnv& env) { reset_in_traffic(env, true); });

// An access that starts while rst_n is low completes after the release
TestRegistration reset_apb_wait("reset_apb_wait", [](TestEnv& env) {
  env.bench.strict_reset_exit = true;
  env.start();
  env.bench.set_reset(true);
  env.bench.run(2);
  const uint64_t release_at = env.bench.cycle + 3;
  env.bench.monitors.push_back([&]() {
    if (env.bench.cycle + 1 >= release_at) env.bench.set_reset(false);
  });
  bool error = true;
  const uint32_t id = env.bench.apb.read(RYG_ID, &error);
  env.bench.monitors.clear();
  env.expect(id == RYG_ID_VALUE && !error, format("read across the reset gave %08x", id));
  env.expect(env.bench.apb.last_wait_states >= 3, "access completed inside reset");
  env.sb.note_block_reset();
});

// ----------------------------------------------------------------------------
// MLC, TLC and QLC jobs with several vendors
// ----------------------------------------------------------------------------
TestRegistration modes_vendors("modes_vendors", [](TestEnv& env) {
  env.start();
  struct Setup {
    const char* vendor;
    int mode;
    int level;
    uint32_t order;
    int rotate;
  };
  const Setup setups[] = {
      {"vendor_a", RYG_MODE_MLC, 1, ryg::ORDER_ASCENDING, 0},
      {"vendor_a", RYG_MODE_TLC, 3, ryg::ORDER_DESCENDING, 0},
      {"vendor_a", RYG_MODE_QLC, 14, ryg::ORDER_ASCENDING, 100},
      {"vendor_b", RYG_MODE_MLC, 2, ryg::ORDER_DESCENDING, 0},
      {"vendor_b", RYG_MODE_TLC, 6, ryg::ORDER_ASCENDING, 60},
      {"vendor_b", RYG_MODE_QLC, 7, ryg::ORDER_ASCENDING, 0},
      {"vendor_c", RYG_MODE_QLC, 0, ryg::ORDER_DESCENDING, 0},
  };
  for (const Setup& setup : setups) {
    env.configure(setup.vendor, setup.mode, setup.rotate);
    ryg::Descriptor desc = env.descriptor();
    desc.target = static_cast<uint32_t>(env.rng.range(0, 3));
    desc.level = static_cast<uint32_t>(setup.level);
    desc.order = setup.order;
    if (setup.order == ryg::ORDER_DESCENDING) desc.start = env.profile.max_offset;
    desc.step = 2;
    desc.levels = static_cast<uint32_t>((env.profile.max_offset - env.profile.min_offset) / 2 + 1);
    desc.row = 0xA5C300 + desc.job_id;
    desc.column = 0x0208;
    desc.page_beats = 1536;
    desc.read_records = true;
    desc.hist_dump = true;
    env.run(desc);
  }
});

}  // namespace
}  // namespace tb
