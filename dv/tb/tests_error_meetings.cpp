// ============================================================================
// tests_error_meetings.cpp
// Errors meeting other errors, aborts, restores and sets
// ============================================================================

#include <algorithm>
#include <vector>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

constexpr uint64_t kFlushAfterEvent = 8;
constexpr uint64_t kAbortIdleTarget = 32;
constexpr unsigned kRecordStatusShift = 16;

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
ryg::Descriptor short_job(TestEnv& env) {
  ryg::Descriptor desc = env.descriptor();
  desc.levels = 4;
  desc.step = 16;
  desc.start = -32;
  desc.page_beats = 256;
  desc.read_records = true;
  return desc;
}

JobOptions failed_with(int status) {
  JobOptions options;
  options.ending = Ending::kFailed;
  options.failed_status = status;
  return options;
}

size_t reads_per_page(const ryg::Descriptor& desc) {
  return static_cast<size_t>(desc.levels) * desc.repeat;
}

uint64_t record_address(const ryg::Descriptor& desc, unsigned beat) {
  return desc.result_base + RYG_MEM_JOB_RECORD + 8ull * beat;
}

uint64_t map_address(const ryg::Descriptor& desc, uint32_t page) {
  return desc.ref_base + static_cast<uint64_t>(page) * desc.ref_stride;
}

uint64_t map_last_byte(const ryg::Descriptor& desc, uint32_t page) {
  return map_address(desc, page) + 16ull * desc.page_beats - 1;
}

// Index of the first entry from `from` on with the given TIMING marker
size_t marker_entry(TestEnv& env, size_t from, unsigned marker, int target) {
  const auto& entries = env.bench.phy.entries;
  for (size_t index = from; index < entries.size(); ++index)
    if (entries[index].kind == RYG_PHY_TIMING && entries[index].arg == marker &&
        entries[index].target == target)
      return index;
  return entries.size();
}

bool any_write_between(TestEnv& env, uint64_t first, uint64_t last, uint64_t since) {
  for (const AxiWrite& write : env.bench.mem.write_log)
    if (write.address >= first && write.address <= last && write.cycle >= since) return true;
  return false;
}

// Level changes to offset 0 of the job's level between two cycles
size_t restores_between(TestEnv& env, const ryg::Descriptor& desc, uint64_t after,
                        uint64_t before) {
  const int index = ryg::level_table_index(desc.mode, desc.level);
  size_t count = 0;
  for (const FeatureEvent& feature : env.bench.dies.features)
    count += feature.target == static_cast<int>(desc.target) && feature.level_index == index &&
             feature.offset == 0 && feature.cycle > after && feature.cycle < before;
  return count;
}

// The job of `report` ran the pending restore ahead of its start template
void check_restore_ahead(TestEnv& env, const JobReport& report, uint64_t since) {
  if (report.first_entry < 0) {
    env.sb.fail("next job: no start template seen");
    return;
  }
  const uint64_t start = env.bench.phy.entries[static_cast<size_t>(report.first_entry)].cycle;
  const size_t restores = restores_between(env, report.desc, since, start);
  env.expect(restores == 1, format("next job: %zu restores to offset 0 ahead of its start, "
                                   "expected 1", restores));
}

// ABORT, then ENGINE_BUSY polled until clear
uint64_t abort_and_measure(TestEnv& env, const char* point, uint64_t* written) {
  env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), format("abort %s refused", point));
  *written = env.bench.cycle;
  uint64_t idle_after = 0;
  for (int poll = 0; poll < 2000 && !idle_after; ++poll)
    if (!(env.status() & RYG_STATUS_ENGINE_BUSY)) idle_after = env.bench.cycle - *written;
  std::printf("figure abort_%s %llu cycles (target %llu)\n", point,
              static_cast<unsigned long long>(idle_after),
              static_cast<unsigned long long>(kAbortIdleTarget));
  env.expect(idle_after != 0 && idle_after <= kAbortIdleTarget,
             format("abort %s: ENGINE_BUSY clear %llu cycles after the write (0 is never)", point,
                    static_cast<unsigned long long>(idle_after)));
  return idle_after;
}

bool wait_axi_quiet(TestEnv& env) {
  for (int poll = 0; poll < 100000; ++poll) {
    if (!(env.status() & RYG_STATUS_AXI_BUSY) && env.bench.mem.idle()) return true;
    env.bench.run(8);
  }
  return false;
}

// Completion at the head of the queue, not popped
bool wait_posted(TestEnv& env) {
  for (int poll = 0; poll < 100000; ++poll) {
    if (env.status() & RYG_STATUS_COMP_VALID) return true;
    env.bench.run(8);
  }
  return false;
}

void slow_map_reads(TestEnv& env, int latency_min, int latency_max) {
  env.bench.mem.ar_ready_probability = 0.7;
  env.bench.mem.r_valid_probability = 0.8;
  env.bench.mem.r_latency_min = latency_min;
  env.bench.mem.r_latency_max = latency_max;
}

void default_memory(TestEnv& env) {
  env.bench.mem.aw_ready_probability = 0.7;
  env.bench.mem.w_ready_probability = 0.8;
  env.bench.mem.ar_ready_probability = 0.7;
  env.bench.mem.r_valid_probability = 0.8;
  env.bench.mem.b_latency_min = 1;
  env.bench.mem.b_latency_max = 12;
  env.bench.mem.r_latency_min = 2;
  env.bench.mem.r_latency_max = 16;
}

// ----------------------------------------------------------------------------
// Class-map read error and PHY error in one job
// ----------------------------------------------------------------------------
ryg::Descriptor classified_job(TestEnv& env) {
  ryg::Descriptor desc = short_job(env);
  desc.classify = true;
  desc.pages = 3;
  return desc;
}

// Page 1's map is whole before its first DOUT, so a map read in flight during
// page 1 belongs to page 2. Page 2's map starts to answer with an error at a
// chosen cycle, which sets the order of the two errors.
void arm_map_error(TestEnv& env, const ryg::Descriptor& desc, int* outstanding) {
  *outstanding = env.bench.mem.reads_outstanding();
  env.bench.mem.add_error_range(map_address(desc, 2), map_last_byte(desc, 2), false, true);
}

TestRegistration map_error_before_phy_error("map_error_before_phy_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr uint32_t kWatchdog = 4000;
  constexpr int kBeatsSent = 20;
  env.sb.write(RYG_WATCHDOG, kWatchdog);

  // First read of page 1 stalls, then page 2's map fails
  ryg::Descriptor desc = classified_job(env);
  env.write_class_maps(desc);
  slow_map_reads(env, 300, 400);
  const size_t stalled = env.bench.phy.bursts.size() + reads_per_page(desc);
  env.bench.phy.stall_burst(static_cast<int>(stalled), kBeatsSent);
  int outstanding = -1;
  env.bench.monitors.push_back([&]() {
    if (outstanding < 0 && env.bench.phy.bursts.size() > stalled &&
        env.bench.phy.bursts[stalled].beats.size() == static_cast<size_t>(kBeatsSent))
      arm_map_error(env, desc, &outstanding);
  });

  ryg::Descriptor next = classified_job(env);
  next.pages = 2;
  env.write_class_maps(next);
  env.sb.push(desc);
  env.sb.push(next);
  env.sb.finish(failed_with(RYG_STATUS_AXI_READ_ERROR));
  env.bench.monitors.clear();

  // The read error stopped the stalled burst ahead of the watchdog
  env.expect(env.bench.phy.bursts.size() > stalled, "the stalled burst never started");
  if (env.bench.phy.bursts.size() <= stalled) return;
  const PhyBurst& burst = env.bench.phy.bursts[stalled];
  const uint64_t expiry = burst.last_cycle + kWatchdog;
  const uint64_t flush = env.bench.phy.first_flush_from(burst.last_cycle);
  std::printf("stalled burst's last beat in cycle %llu, %d map reads outstanding, flush in cycle "
              "%llu, expiry due %llu\n",
              static_cast<unsigned long long>(burst.last_cycle), outstanding,
              static_cast<unsigned long long>(flush), static_cast<unsigned long long>(expiry));
  env.expect(outstanding > 0, "no map read of page 2 outstanding at the stall");
  env.sb.check_equal("beats of the stalled burst", burst.beats.size(), kBeatsSent);
  env.expect(burst.flushed, "the stalled burst was not flushed");
  env.expect(flush != 0 && flush < expiry, "the read error did not stop the stalled burst");

  // The stopped watchdog never fires, and the queued job runs with the drained
  // map bursts still arriving
  env.bench.mem.clear_error_ranges();
  default_memory(env);
  const JobReport report = env.sb.finish();
  check_restore_ahead(env, report, flush);
  env.bench.run(kWatchdog + 200);
  env.sb.check_equal("flushes after the failed job",
                     env.bench.phy.flushes_between(flush + 1, env.bench.cycle), 0);
});

TestRegistration phy_error_before_map_error("phy_error_before_map_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr int kFaultBeat = 100;

  // Early last beat on the first read of page 1, then page 2's map reads
  // still in flight answer with an error
  ryg::Descriptor desc = classified_job(env);
  env.write_class_maps(desc);
  slow_map_reads(env, 300, 400);
  const size_t faulty = env.bench.phy.bursts.size() + reads_per_page(desc);
  env.bench.phy.inject_length_fault(static_cast<int>(faulty), LengthFault::kEarly, kFaultBeat);
  int outstanding = -1;
  env.bench.monitors.push_back([&]() {
    if (env.bench.phy_flush && outstanding < 0 && env.bench.phy.bursts.size() > faulty)
      arm_map_error(env, desc, &outstanding);
  });

  ryg::Descriptor next = classified_job(env);
  next.pages = 2;
  env.write_class_maps(next);
  env.sb.push(desc);
  env.sb.push(next);
  env.sb.finish(failed_with(RYG_STATUS_PHY_LENGTH));
  env.bench.monitors.clear();

  env.expect(env.bench.phy.bursts.size() > faulty, "the faulty burst never started");
  if (env.bench.phy.bursts.size() <= faulty) return;
  const PhyBurst& burst = env.bench.phy.bursts[faulty];
  const uint64_t flush = env.bench.phy.first_flush_from(burst.fault_cycle);
  std::printf("faulty beat in cycle %llu, flush in cycle %llu, %d map reads outstanding\n",
              static_cast<unsigned long long>(burst.fault_cycle),
              static_cast<unsigned long long>(flush), outstanding);
  env.expect(burst.fault_cycle != 0 && flush != 0 && flush <= burst.fault_cycle + kFlushAfterEvent,
             "no flush within 8 cycles of the length error");
  env.expect(outstanding > 0, "no map read of page 2 outstanding at the length error");

  // The drained beats of page 2's map carried the errors, all after the flush
  size_t error_beats = 0;
  uint64_t first_error = 0;
  for (const AxiErrorBeat& beat : env.bench.mem.read_errors) {
    if (beat.address < map_address(desc, 2) || beat.address > map_last_byte(desc, 2)) continue;
    if (!error_beats++) first_error = beat.cycle;
  }
  std::printf("%zu map error beats drained, the first in cycle %llu\n", error_beats,
              static_cast<unsigned long long>(first_error));
  env.expect(error_beats > 0, "no error beat of page 2's map was drained");
  env.expect(!error_beats || first_error > flush,
             format("map error beat in cycle %llu, not after the flush in cycle %llu",
                    static_cast<unsigned long long>(first_error),
                    static_cast<unsigned long long>(flush)));

  env.bench.mem.clear_error_ranges();
  default_memory(env);
  const JobReport report = env.sb.finish();
  check_restore_ahead(env, report, flush);
  if (report.first_entry >= 0) {
    const uint64_t start = env.bench.phy.entries[static_cast<size_t>(report.first_entry)].cycle;
    const size_t later = env.bench.phy.flushes_between(flush + 1, start);
    std::printf("%zu flushes between the length error's flush and the next job's start\n", later);
    env.sb.check_equal("flushes after the drained map errors", later, 0);
  }
});

// ----------------------------------------------------------------------------
// Write errors with a PHY error in the same job
// ----------------------------------------------------------------------------
TestRegistration write_error_then_phy_error("write_error_then_phy_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr uint32_t kWatchdog = 300;
  env.sb.write(RYG_WATCHDOG, kWatchdog);
  env.bench.mem.b_latency_min = 1;
  env.bench.mem.b_latency_max = 12;

  // Page 0's record fails, then page 2 stalls; the set is left HELD
  ryg::Descriptor desc = short_job(env);
  desc.pages = 3;
  desc.hold = true;
  desc.hist_dump = true;
  const uint64_t page_record = desc.result_base + RYG_MEM_PAGE_BLOCKS;
  env.bench.mem.add_error_range(page_record, page_record + RYG_MEM_RECORD_BYTES - 1, true, false);
  const size_t stalled = env.bench.phy.bursts.size() + 2 * reads_per_page(desc) + 1;
  env.bench.phy.stall_burst(static_cast<int>(stalled), 30);
  const size_t responses = env.bench.mem.error_responses.size();
  const uint64_t pushed = env.bench.cycle;
  env.sb.push(desc);
  const JobReport report = env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));

  const uint64_t flush = env.bench.phy.first_flush_from(pushed);
  env.expect(env.bench.mem.error_responses.size() > responses, "no write error response");
  if (env.bench.mem.error_responses.size() > responses)
    env.expect(env.bench.mem.error_responses[responses] < flush,
               "the write error came after the PHY error");
  const int set = static_cast<int>(RYG_COMP_SET_INDEX(report.comp_lo));
  env.sb.check_equal("state of the held set", RYG_STATUS_SET_STATE(env.status(), set),
                     RYG_SET_HELD);
  env.expect(!any_write_between(env, desc.result_base + RYG_MEM_HIST_DUMP,
                                desc.result_base + RYG_MEM_HIST_DUMP +
                                    8ull * RYG_MEM_HIST_DUMP_BEATS - 1,
                                pushed),
             "histogram dump written after a PHY error");
  env.sb.release_set(set);
  env.bench.mem.clear_error_ranges();

  // PHY error first, then the job record's own second burst fails; beat 0
  // still lands and must show the sweep's error
  ryg::Descriptor second = short_job(env);
  second.pages = 2;
  env.bench.mem.add_error_range(record_address(second, RYG_MEM_JOB_RECORD_BEATS - 1),
                                record_address(second, RYG_MEM_JOB_RECORD_BEATS) - 1, true, false);
  const size_t second_stalled = env.bench.phy.bursts.size() + reads_per_page(second) + 2;
  env.bench.phy.stall_burst(static_cast<int>(second_stalled), 50);
  const size_t responses_before = env.bench.mem.error_responses.size();
  const uint64_t second_pushed = env.bench.cycle;
  env.sb.push(second);
  env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  const uint64_t second_flush = env.bench.phy.first_flush_from(second_pushed);
  env.expect(env.bench.mem.error_responses.size() > responses_before,
             "no error response on the job record");
  if (env.bench.mem.error_responses.size() > responses_before)
    env.expect(env.bench.mem.error_responses[responses_before] > second_flush,
               "the record's error response came before the PHY error");
  env.expect(env.bench.mem.written_since(record_address(second, 0), second_pushed),
             "first beat of the job record never written");
  env.bench.mem.clear_error_ranges();

  const JobReport last = env.run(short_job(env));
  check_restore_ahead(env, last, second_flush);
});

// ----------------------------------------------------------------------------
// Write error on the job record and on a page record
// ----------------------------------------------------------------------------
// The record's last beat fails, so its first burst lands and shows the status
// known when the record was formed
void record_error_job(TestEnv& env, bool decode_error) {
  ryg::Descriptor desc = short_job(env);
  desc.hist_dump = true;
  env.bench.mem.add_error_range(record_address(desc, RYG_MEM_JOB_RECORD_BEATS - 1),
                                record_address(desc, RYG_MEM_JOB_RECORD_BEATS) - 1, true, false,
                                decode_error);
  const size_t responses = env.bench.mem.error_responses.size();
  const uint64_t pushed = env.bench.cycle;
  env.sb.push(desc);
  const bool posted = wait_posted(env);
  env.expect(posted, "no completion");
  const char* kind = decode_error ? "DECERR" : "SLVERR";
  env.expect(env.bench.mem.error_responses.size() == responses + 1,
             format("%zu error responses, expected the record's one %s",
                    env.bench.mem.error_responses.size() - responses, kind));
  const uint64_t address = record_address(desc, 0);
  env.expect(env.bench.mem.written_since(address, pushed),
             format("%s: first beat of the job record never written", kind));
  const uint64_t beat = env.bench.mem.read(address);
  env.sb.check_equal(format("%s: job record status", kind), (beat >> kRecordStatusShift) & 0xF,
                     RYG_STATUS_OK);

  JobOptions options;
  options.failed_status = RYG_STATUS_AXI_WRITE_ERROR;
  options.record_status = RYG_STATUS_OK;
  env.sb.finish(options);
  env.bench.mem.clear_error_ranges();
}

TestRegistration record_write_error("record_write_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  record_error_job(env, false);
  record_error_job(env, true);

  // DECERR on page 0's record; the job record formed at the end shows it
  ryg::Descriptor desc = short_job(env);
  desc.pages = 2;
  const uint64_t page_record = desc.result_base + RYG_MEM_PAGE_BLOCKS;
  env.bench.mem.add_error_range(page_record, page_record + RYG_MEM_RECORD_BYTES - 1, true, false,
                                true);
  JobOptions options;
  options.failed_status = RYG_STATUS_AXI_WRITE_ERROR;
  env.sb.push(desc);
  env.sb.finish(options);
  env.bench.mem.clear_error_ranges();
  env.run(short_job(env));
});

// ----------------------------------------------------------------------------
// Write error on the last page record of an LLR job
// ----------------------------------------------------------------------------
// The error response may come before or after the job record is formed, so
// the record may show OK or AXI_WRITE_ERROR
TestRegistration page_write_error_llr("page_write_error_llr", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_MLC);
  const struct {
    bool llr;
    int latency_min, latency_max;
    bool decode_error;
  } cases[] = {{true, 150, 200, false}, {false, 150, 200, true}, {false, 1, 3, false}};

  for (const auto& entry : cases) {
    ryg::Descriptor desc = env.descriptor();
    desc.level = 1;
    desc.classify = true;
    desc.llr = entry.llr;
    desc.hist_dump = entry.llr;
    desc.read_records = true;
    desc.pages = 2;
    desc.levels = 32;
    desc.step = 8;
    desc.start = -128;
    desc.page_beats = 512;
    env.write_class_maps(desc);
    const uint64_t block_bytes = RYG_MEM_RECORD_BYTES * (1 + reads_per_page(desc));
    const uint64_t page_record = desc.result_base + RYG_MEM_PAGE_BLOCKS + block_bytes;
    env.bench.mem.add_error_range(page_record, page_record + RYG_MEM_RECORD_BYTES - 1, true, false,
                                  entry.decode_error);
    env.bench.mem.b_latency_min = entry.latency_min;
    env.bench.mem.b_latency_max = entry.latency_max;
    const size_t responses = env.bench.mem.error_responses.size();
    const uint64_t pushed = env.bench.cycle;
    env.sb.push(desc);
    env.expect(wait_posted(env), "no completion");
    env.expect(env.bench.mem.error_responses.size() == responses + 1,
               format("%zu error responses, expected the page record's one",
                      env.bench.mem.error_responses.size() - responses));

    const uint64_t address = record_address(desc, 0);
    env.expect(env.bench.mem.written_since(address, pushed), "job record never written");
    const uint64_t beat = env.bench.mem.read(address);
    const uint64_t status = (beat >> kRecordStatusShift) & 0xF;
    std::printf("page record error, llr %d, responses after %d to %d cycles: job record shows "
                "%s\n", entry.llr, entry.latency_min, entry.latency_max,
                status == RYG_STATUS_OK ? "OK" : "AXI_WRITE_ERROR");
    env.expect(status == RYG_STATUS_OK || status == RYG_STATUS_AXI_WRITE_ERROR,
               format("job record status %llu", static_cast<unsigned long long>(status)));

    JobOptions options;
    options.failed_status = RYG_STATUS_AXI_WRITE_ERROR;
    options.record_status = RYG_STATUS_OK;
    options.record_status_alt = RYG_STATUS_AXI_WRITE_ERROR;
    const JobReport report = env.sb.finish(options);
    if (entry.llr)
      env.expect(RYG_COMP_VALLEY_VALID(report.comp_hi), "LLR pass skipped after a write error");
    env.bench.mem.clear_error_ranges();
  }
  default_memory(env);
  ryg::Descriptor last = short_job(env);
  last.level = 1;
  env.run(last);
});

// ----------------------------------------------------------------------------
// Read error on a held, dumped and LLR job
// ----------------------------------------------------------------------------
std::vector<uint32_t> read_llr_registers(TestEnv& env) {
  std::vector<uint32_t> values;
  values.push_back(env.sb.read(RYG_LLR_VALLEY));
  values.push_back(env.sb.read(RYG_LLR_SOFT0));
  values.push_back(env.sb.read(RYG_LLR_SOFT1));
  values.push_back(env.sb.read(RYG_LLR_FLAGS));
  for (int region = 0; region < ryg::kRegions; ++region)
    values.push_back(env.sb.read(RYG_LLR(region)));
  return values;
}

TestRegistration map_decode_error_held("map_decode_error_held", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_MLC);

  ryg::Descriptor desc = env.descriptor();
  desc.level = 1;
  desc.classify = true;
  desc.llr = true;
  desc.hist_dump = true;
  desc.read_records = true;
  desc.levels = 32;
  desc.step = 8;
  desc.start = -128;
  desc.page_beats = 512;

  // A finished LLR pass fills the LLR registers
  ryg::Descriptor warm = desc;
  env.write_class_maps(warm);
  env.run(warm);
  const std::vector<uint32_t> before = read_llr_registers(env);
  env.expect(RYG_LLR_VALLEY_VALID(before.front()), "LLR_VALLEY not valid after an LLR pass");

  // DECERR on page 1's map, fetched while page 0 is swept
  desc.job_id = env.next_job_id++;
  desc.result_base = env.result_area(desc.job_id);
  desc.ref_base = env.ref_area(desc.job_id);
  desc.hold = true;
  desc.pages = 3;
  env.write_class_maps(desc);
  env.bench.mem.add_error_range(map_address(desc, 1) + 6144, map_address(desc, 1) + 6151, false,
                                true, true);
  slow_map_reads(env, 300, 400);
  const uint64_t pushed = env.bench.cycle;
  env.sb.push(desc);
  JobOptions options = failed_with(RYG_STATUS_AXI_READ_ERROR);
  const JobReport report = env.sb.finish(options);
  env.bench.mem.clear_error_ranges();
  default_memory(env);

  // The set is HELD, the dump and the LLR pass skipped
  const int set = static_cast<int>(RYG_COMP_SET_INDEX(report.comp_lo));
  env.expect(RYG_COMP_SET_USED(report.comp_lo) && RYG_COMP_HELD(report.comp_lo),
             "completion does not show a held set");
  env.sb.check_equal("state of the held set", RYG_STATUS_SET_STATE(env.status(), set),
                     RYG_SET_HELD);
  env.expect(!any_write_between(env, desc.result_base + RYG_MEM_HIST_DUMP,
                                desc.result_base + RYG_MEM_HIST_DUMP +
                                    8ull * RYG_MEM_HIST_DUMP_BEATS - 1,
                                pushed),
             "histogram dump written after a read error");
  const std::vector<uint32_t> after = read_llr_registers(env);
  for (size_t k = 0; k < before.size(); ++k)
    env.sb.check_equal(format("LLR register %zu after the failed job", k), after[k], before[k]);
  std::printf("read error job: %u pages and %u reads done, set %d held\n",
              RYG_COMP_PAGES(report.comp_hi), report.expected.reads_done, set);
  env.expect(report.expected.reads_done > 0, "no read completed ahead of the read error");

  // The next job takes the other set; the held one keeps its contents
  ryg::Descriptor next = warm;
  next.job_id = env.next_job_id++;
  next.result_base = env.result_area(next.job_id);
  next.ref_base = env.ref_area(next.job_id);
  env.write_class_maps(next);
  const JobReport other = env.run(next);
  env.expect(static_cast<int>(RYG_COMP_SET_INDEX(other.comp_lo)) != set,
             "the next job took the held set");
  auto compare = [&](const char* when) {
    const ryg::HistSet seen = env.sb.read_set(set);
    const ryg::HistSet& want = report.expected.hist;
    size_t wrong = 0;
    for (int bin = 0; bin < ryg::kBins; ++bin)
      wrong += (seen.a[bin] != want.a[bin]) + (seen.b[bin] != want.b[bin]);
    wrong += (seen.above_a != want.above_a) + (seen.above_b != want.above_b);
    env.expect(wrong == 0, format("held set %s: %zu counts differ from the reads before the "
                                  "error", when, wrong));
  };
  compare("after the next job");
  env.sb.release_set(set);
  env.sb.check_equal("state of the released set", RYG_STATUS_SET_STATE(env.status(), set),
                     RYG_SET_FREE);
  compare("after the release");
});

// ----------------------------------------------------------------------------
// Abort around a watchdog expiry
// ----------------------------------------------------------------------------
// The abort write lands at a cycle offset from the expiry. Slow write
// responses keep the completion unposted across the whole range, so every
// case must end ABORTED.
TestRegistration abort_meets_phy_error("abort_meets_phy_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr uint32_t kWatchdog = 200;
  constexpr int kBeatsSent = 40;
  env.sb.write(RYG_WATCHDOG, kWatchdog);
  env.bench.mem.b_latency_min = 150;
  env.bench.mem.b_latency_max = 200;

  const int offsets[] = {-6, -2, -1, 0, 1, 2, 3, 6, 40};
  for (int offset : offsets) {
    ryg::Descriptor desc = short_job(env);
    desc.pages = 2;
    const size_t stalled = env.bench.phy.bursts.size() + 2;
    env.bench.phy.stall_burst(static_cast<int>(stalled), kBeatsSent);
    env.sb.allow_writes(record_address(desc, 0),
                        record_address(desc, RYG_MEM_JOB_RECORD_BEATS) - 1);
    const uint64_t pushed = env.bench.cycle;
    env.sb.push(desc);

    const bool reached = env.bench.run_until([&]() {
      return env.bench.phy.bursts.size() > stalled &&
             env.bench.phy.bursts[stalled].beats.size() == static_cast<size_t>(kBeatsSent);
    }, 400000);
    env.expect(reached, "the stalled burst never reached its stall point");
    if (!reached) return;
    const uint64_t expiry = env.bench.phy.bursts[stalled].last_cycle + kWatchdog;
    // The write takes effect at the edge that ends its access phase, two
    // cycles after it starts
    const uint64_t start = expiry + offset - 2;
    env.expect(start > env.bench.cycle, "abort point already passed");
    if (start > env.bench.cycle) env.bench.run(start - env.bench.cycle);

    const char* point = "meets_expiry";
    uint64_t written = 0;
    abort_and_measure(env, point, &written);
    std::printf("abort at expiry %+d: written in cycle %llu, expiry %llu\n", offset,
                static_cast<unsigned long long>(written), static_cast<unsigned long long>(expiry));
    const uint64_t flush_lower = written > 1 ? written - 1 : 0;
    env.expect(env.bench.phy.flushes_between(flush_lower, written + kFlushAfterEvent) >= 1,
               format("abort at expiry %+d: no flush within 8 cycles of the abort", offset));
    env.expect(wait_axi_quiet(env), format("abort at expiry %+d: AXI never quiet", offset));
    env.sb.check_equal(format("abort at expiry %+d: flushes after the abort", offset),
                       env.bench.phy.flushes_between(written + kFlushAfterEvent + 1,
                                                     env.bench.cycle),
                       0);
    env.expect(env.status() & RYG_STATUS_RESTORE_PEND,
               format("abort at expiry %+d: RESTORE_PEND clear", offset));

    // A record formed before the abort may land, holding the timeout
    const bool record_written = env.bench.mem.written_since(record_address(desc, 0), pushed);
    if (record_written)
      env.sb.check_equal(format("abort at expiry %+d: job record status", offset),
                         (env.bench.mem.read(record_address(desc, 0)) >> kRecordStatusShift) & 0xF,
                         RYG_STATUS_PHY_TIMEOUT);
    if (offset <= -2)
      env.expect(!record_written,
                 format("abort at expiry %+d: job record written for a job aborted before any "
                        "error", offset));
    std::printf("abort at expiry %+d: job record %s\n", offset,
                record_written ? "written" : "not written");

    JobOptions aborted;
    aborted.ending = Ending::kAborted;
    aborted.readback = false;
    aborted.llr_registers = false;
    env.sb.finish(aborted);
  }

  env.bench.mem.b_latency_min = 1;
  env.bench.mem.b_latency_max = 12;
  const uint64_t before = env.bench.cycle;
  const JobReport last = env.run(short_job(env));
  check_restore_ahead(env, last, before);
});

// Page 2's map turns to errors while its beats flow, at a cycle offset from
// the abort write, so the read error comes just before or just after the abort
TestRegistration abort_meets_map_error("abort_meets_map_error", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.bench.mem.ar_ready_probability = 1.0;
  env.bench.mem.r_valid_probability = 1.0;
  env.bench.mem.r_latency_min = 2;
  env.bench.mem.r_latency_max = 4;
  env.bench.mem.b_latency_min = 150;
  env.bench.mem.b_latency_max = 200;
  constexpr uint64_t kLead = 8;

  const int offsets[] = {-6, -3, -2, -1, 0, 1, 2, 4, 8};
  for (int offset : offsets) {
    ryg::Descriptor desc = classified_job(env);
    env.write_class_maps(desc);
    const size_t watched = env.bench.phy.bursts.size() + reads_per_page(desc);
    env.sb.allow_writes(record_address(desc, 0),
                        record_address(desc, RYG_MEM_JOB_RECORD_BEATS) - 1);
    const uint64_t pushed = env.bench.cycle;
    env.sb.push(desc);
    const bool reached = env.bench.run_until([&]() {
      return env.bench.phy.bursts.size() > watched &&
             env.bench.phy.bursts[watched].beats.size() >= 10;
    }, 400000);
    env.expect(reached, format("abort at map error %+d: page 1 never started", offset));
    if (!reached) return;

    // The abort write starts kLead cycles from here and takes effect two
    // cycles later
    const uint64_t written_due = env.bench.cycle + kLead + 2;
    const uint64_t arm_at = written_due + offset;
    int outstanding = -1;
    env.bench.monitors.push_back([&]() {
      if (outstanding < 0 && env.bench.cycle >= arm_at) arm_map_error(env, desc, &outstanding);
    });
    env.bench.run(kLead);
    uint64_t written = 0;
    abort_and_measure(env, "meets_map_error", &written);
    env.bench.run_until([&]() { return outstanding >= 0; }, 100);
    env.bench.monitors.clear();
    const uint64_t flush = env.bench.phy.first_flush_from(arm_at > 8 ? arm_at - 8 : 0);
    std::printf("abort at map error %+d: error from cycle %llu with %d map reads in flight, abort "
                "written in cycle %llu, first flush in cycle %llu\n",
                offset, static_cast<unsigned long long>(arm_at), outstanding,
                static_cast<unsigned long long>(written), static_cast<unsigned long long>(flush));
    env.sb.check_equal(format("abort at map error %+d: write cycle", offset), written,
                       written_due);
    if (offset < 0)
      env.expect(outstanding > 0,
                 format("abort at map error %+d: no map read of page 2 in flight", offset));
    const uint64_t flush_lower = written > 1 ? written - 1 : 0;
    env.expect(env.bench.phy.flushes_between(flush_lower, written + kFlushAfterEvent) >= 1,
               format("abort at map error %+d: no flush within 8 cycles of the abort", offset));
    env.expect(wait_axi_quiet(env), format("abort at map error %+d: AXI never quiet", offset));
    env.sb.check_equal(format("abort at map error %+d: flushes after the abort", offset),
                       env.bench.phy.flushes_between(written + kFlushAfterEvent + 1,
                                                     env.bench.cycle),
                       0);
    const bool record_written = env.bench.mem.written_since(record_address(desc, 0), pushed);
    if (record_written)
      env.sb.check_equal(format("abort at map error %+d: job record status", offset),
                         (env.bench.mem.read(record_address(desc, 0)) >> kRecordStatusShift) & 0xF,
                         RYG_STATUS_AXI_READ_ERROR);
    env.bench.mem.clear_error_ranges();

    JobOptions aborted;
    aborted.ending = Ending::kAborted;
    aborted.readback = false;
    aborted.llr_registers = false;
    env.sb.finish(aborted);
  }

  default_memory(env);
  const uint64_t before = env.bench.cycle;
  const JobReport last = env.run(short_job(env));
  check_restore_ahead(env, last, before);
});

// ----------------------------------------------------------------------------
// Timeout in a job's own restore, then abort while halted
// ----------------------------------------------------------------------------
TestRegistration own_restore_timeout_halt("own_restore_timeout_halt", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr uint32_t kWatchdog = 300;
  env.sb.write(RYG_WATCHDOG, kWatchdog);
  env.sb.write(RYG_IRQ_MASK, RYG_IRQ_HALTED);

  // The die sticks busy once the last burst is in, so the job-end template's
  // ready wait never ends
  ryg::Descriptor desc = short_job(env);
  desc.pages = 2;
  desc.hist_dump = true;
  const size_t last_burst = env.bench.phy.bursts.size() + desc.pages * reads_per_page(desc) - 1;
  uint64_t stuck_at = 0;
  env.bench.monitors.push_back([&]() {
    if (!stuck_at && env.bench.phy.bursts.size() > last_burst &&
        env.bench.phy.bursts[last_burst].complete) {
      env.bench.dies[0].set_rb_stuck(true);
      stuck_at = env.bench.cycle;
    }
  });
  const uint64_t pushed = env.bench.cycle;
  const size_t first_entry = env.bench.phy.entries.size();
  env.sb.push(desc);
  const JobReport report = env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  env.bench.monitors.clear();
  env.expect(stuck_at != 0, "the die never got stuck");
  env.sb.check_equal("pages done", RYG_COMP_PAGES(report.comp_hi), desc.pages);

  const uint64_t flush = env.bench.phy.first_flush_from(stuck_at);
  env.expect(restores_between(env, desc, stuck_at, flush) == 1,
             "the restore's level change to offset 0 did not reach the die");
  env.expect(marker_entry(env, first_entry, kEndMarker, 0) == env.bench.phy.entries.size(),
             "the job-end template completed on a stuck die");
  const uint32_t state = env.status();
  env.expect((state & RYG_STATUS_HALTED) && (state & RYG_STATUS_RESTORE_PEND),
             format("STATUS %08x after a timeout in the job's own restore", state));
  env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_HALTED, "IRQ_STATUS.HALTED clear");
  env.expect(env.bench.irq, "irq low with HALTED unmasked");
  env.expect(!any_write_between(env, desc.result_base + RYG_MEM_HIST_DUMP,
                                desc.result_base + RYG_MEM_HIST_DUMP +
                                    8ull * RYG_MEM_HIST_DUMP_BEATS - 1,
                                pushed),
             "histogram dump written after a restore timeout");

  // Two jobs wait behind the halt, then an abort drops them
  env.sb.push(short_job(env));
  env.sb.push(short_job(env));
  const size_t entries = env.bench.phy.entries.size();
  env.bench.run(2000);
  env.expect(env.bench.phy.entries.size() == entries, "PHY entries while halted");
  env.sb.check_equal("DESC_COUNT while halted", RYG_STATUS_DESC_COUNT(env.status()), 2);
  const size_t flushes = env.bench.phy.flush_cycles.size();
  uint64_t written = 0;
  abort_and_measure(env, "halted", &written);
  env.bench.run(100);
  env.sb.check_equal("flushes after the abort while halted",
                     env.bench.phy.flush_cycles.size() - flushes, 1);
  if (env.bench.phy.flush_cycles.size() > flushes)
    env.expect(env.bench.phy.flush_cycles[flushes] <= written + kFlushAfterEvent,
               "flush later than 8 cycles after the abort while halted");
  JobOptions flushed;
  flushed.ending = Ending::kFlushed;
  env.sb.finish(flushed);
  env.sb.finish(flushed);
  const uint32_t after = env.status();
  env.expect((after & RYG_STATUS_HALTED) && (after & RYG_STATUS_RESTORE_PEND) &&
                 !(after & RYG_STATUS_COMP_VALID) && RYG_STATUS_DESC_COUNT(after) == 0,
             format("STATUS %08x after the abort while halted", after));

  // An abort with nothing queued does nothing, HALTED stays
  const size_t idle_flushes = env.bench.phy.flush_cycles.size();
  env.sb.command(RYG_CMD_ABORT);
  env.bench.run(100);
  env.sb.check_equal("flushes after an abort with nothing queued",
                     env.bench.phy.flush_cycles.size() - idle_flushes, 0);
  env.expect(!(env.status() & RYG_STATUS_COMP_VALID), "completion after an abort of nothing");
  env.expect(env.status() & RYG_STATUS_HALTED, "HALTED cleared by an abort");

  // RESUME, and the next job starts with the restore
  env.bench.dies[0].set_rb_stuck(false);
  env.sb.command(RYG_CMD_RESUME);
  env.expect(!(env.status() & RYG_STATUS_HALTED), "HALTED set after RESUME");
  const uint64_t resumed = env.bench.cycle;
  const JobReport next = env.run(short_job(env));
  check_restore_ahead(env, next, resumed);
  const uint32_t last = env.status();
  env.expect(!(last & (RYG_STATUS_HALTED | RYG_STATUS_RESTORE_PEND)),
             format("STATUS %08x after the resumed job", last));
});

// ----------------------------------------------------------------------------
// WATCHDOG written while it counts
// ----------------------------------------------------------------------------
TestRegistration watchdog_lowered("watchdog_lowered", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr uint32_t kLong = 5000;
  constexpr uint32_t kShort = 100;

  // In a stalled burst
  env.sb.write(RYG_WATCHDOG, kLong);
  ryg::Descriptor desc = short_job(env);
  const size_t stalled = env.bench.phy.bursts.size() + 1;
  env.bench.phy.stall_burst(static_cast<int>(stalled), 60);
  env.sb.push(desc);
  bool reached = env.bench.run_until([&]() {
    return env.bench.phy.bursts.size() > stalled &&
           env.bench.phy.bursts[stalled].beats.size() == 60 &&
           env.bench.cycle > env.bench.phy.bursts[stalled].last_cycle + 1000;
  }, 400000);
  env.expect(reached, "the stalled burst never reached its stall point");
  env.sb.write(RYG_WATCHDOG, kShort / 2);
  uint64_t written = env.bench.cycle;
  env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  uint64_t flush = env.bench.phy.first_flush_from(written - 1);
  std::printf("WATCHDOG lowered in cycle %llu, flush in cycle %llu\n",
              static_cast<unsigned long long>(written), static_cast<unsigned long long>(flush));
  env.expect(flush != 0 && flush <= written + 1 + kFlushAfterEvent,
             format("burst: flush %lld cycles after WATCHDOG was lowered",
                    static_cast<long long>(flush) - static_cast<long long>(written)));

  // On an entry held back by a stuck die
  env.sb.write(RYG_WATCHDOG, kLong);
  ryg::Descriptor entry_job = short_job(env);
  const size_t target = env.bench.dies.reads.size() + 2;
  uint64_t stuck_at = 0;
  env.bench.monitors.push_back([&]() {
    if (!stuck_at && env.bench.dies.reads.size() >= target) {
      env.bench.dies[0].set_rb_stuck(true);
      stuck_at = env.bench.cycle;
    }
  });
  env.sb.push(entry_job);
  reached = env.bench.run_until([&]() { return stuck_at && env.bench.cycle > stuck_at + 1500; },
                                400000);
  env.expect(reached, "the die never got stuck");
  env.sb.write(RYG_WATCHDOG, kShort);
  written = env.bench.cycle;
  env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  env.bench.monitors.clear();
  env.bench.dies[0].set_rb_stuck(false);
  flush = env.bench.phy.first_flush_from(written - 1);
  std::printf("WATCHDOG lowered in cycle %llu, flush in cycle %llu\n",
              static_cast<unsigned long long>(written), static_cast<unsigned long long>(flush));
  env.expect(flush != 0 && flush <= written + 1 + kFlushAfterEvent,
             format("entry: flush %lld cycles after WATCHDOG was lowered",
                    static_cast<long long>(flush) - static_cast<long long>(written)));

  env.sb.write(RYG_WATCHDOG, 0);
  const uint64_t before = env.bench.cycle;
  const JobReport last = env.run(short_job(env));
  check_restore_ahead(env, last, before);
});

// The sequencer counts only while WATCHDOG is not zero. Whether the count
// resumes or restarts when it is set again is open, so the expiry must come
// between the rest of the first count and a whole new count.
TestRegistration watchdog_zero("watchdog_zero", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr uint32_t kFirst = 400;
  constexpr uint32_t kSecond = 1000;
  env.sb.write(RYG_WATCHDOG, kFirst);

  ryg::Descriptor desc = short_job(env);
  const size_t stalled = env.bench.phy.bursts.size() + 1;
  env.bench.phy.stall_burst(static_cast<int>(stalled), 60);
  env.sb.push(desc);
  const bool reached = env.bench.run_until([&]() {
    return env.bench.phy.bursts.size() > stalled &&
           env.bench.phy.bursts[stalled].beats.size() == 60 &&
           env.bench.cycle > env.bench.phy.bursts[stalled].last_cycle + kFirst / 2;
  }, 400000);
  env.expect(reached, "the stalled burst never reached its stall point");
  env.sb.write(RYG_WATCHDOG, 0);
  const uint64_t zeroed = env.bench.cycle;
  const uint64_t counted = zeroed - env.bench.phy.bursts[stalled].last_cycle;
  const size_t flushes = env.bench.phy.flush_cycles.size();
  env.bench.run(3000);
  const uint32_t state = env.status();
  env.sb.check_equal("flushes with WATCHDOG at zero", env.bench.phy.flush_cycles.size() - flushes,
                     0);
  env.expect((state & RYG_STATUS_JOB_ACTIVE) && !(state & RYG_STATUS_COMP_VALID),
             format("STATUS %08x with WATCHDOG at zero in a stalled burst", state));

  env.sb.write(RYG_WATCHDOG, kSecond);
  const uint64_t armed = env.bench.cycle;
  env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  const uint64_t flush = env.bench.phy.first_flush_from(armed);
  std::printf("WATCHDOG zero in cycle %llu, %u in cycle %llu, flush in cycle %llu\n",
              static_cast<unsigned long long>(zeroed), kSecond,
              static_cast<unsigned long long>(armed), static_cast<unsigned long long>(flush));
  env.expect(flush != 0 && flush <= armed + 1 + kSecond + kFlushAfterEvent,
             "no timeout within WATCHDOG cycles after it was set again");
  const uint64_t earliest = armed + kSecond - std::min<uint64_t>(kSecond, counted + 1);
  env.expect(flush >= earliest,
             format("timeout %lld cycles after WATCHDOG was set to %u again, %llu cycles of the "
                    "stall were counted before it was zero",
                    static_cast<long long>(flush) - static_cast<long long>(armed), kSecond,
                    static_cast<unsigned long long>(counted)));

  env.sb.write(RYG_WATCHDOG, 0);
  const uint64_t before = env.bench.cycle;
  const JobReport last = env.run(short_job(env));
  check_restore_ahead(env, last, before);
});

// ----------------------------------------------------------------------------
// Stray beats after an error flush
// ----------------------------------------------------------------------------
TestRegistration stray_after_error_flush("stray_after_error_flush", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  constexpr int kTrailing = 3;
  env.sb.write(RYG_WATCHDOG, 200);
  env.sb.write(RYG_IRQ_MASK, RYG_IRQ_STRAY);
  env.sb.command(RYG_CMD_CLEAR_COUNTERS);
  env.bench.phy.flush_trailing_beats = kTrailing;

  // Timeout in a burst, the PHY sends beats on after the flush
  ryg::Descriptor desc = short_job(env);
  const size_t stalled = env.bench.phy.bursts.size() + 2;
  env.bench.phy.stall_burst(static_cast<int>(stalled), 80);
  uint64_t sent = env.bench.phy.stray_beats_sent;
  env.sb.push(desc);
  env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  env.bench.run(50);
  uint64_t strays = env.bench.phy.stray_beats_sent - sent;
  env.sb.check_equal("beats sent after the timeout flush", strays, kTrailing);
  env.sb.check_equal("CNT_STRAY after the timeout", env.sb.read(RYG_CNT_STRAY), strays);
  env.expect(env.sb.read(RYG_IRQ_STATUS) & RYG_IRQ_STRAY, "IRQ_STATUS.STRAY clear");
  env.expect(env.bench.irq, "irq low with STRAY unmasked");
  env.sb.write(RYG_IRQ_STATUS, RYG_IRQ_STRAY);

  // Late last beat: the beat after the error is stray, and so is any beat
  // sent after the flush
  ryg::Descriptor late = short_job(env);
  late.pages = 2;
  const size_t faulty = env.bench.phy.bursts.size() + 5;
  env.bench.phy.inject_length_fault(static_cast<int>(faulty), LengthFault::kLate);
  sent = env.bench.phy.stray_beats_sent;
  const uint32_t counted = env.sb.read(RYG_CNT_STRAY);
  env.sb.push(late);
  env.sb.finish(failed_with(RYG_STATUS_PHY_LENGTH));
  env.bench.run(50);
  const PhyBurst& burst = env.bench.phy.bursts.at(faulty);
  const uint64_t extra = burst.beats.size() - static_cast<size_t>(burst.beats_asked);
  strays = env.bench.phy.stray_beats_sent - sent + extra;
  std::printf("late burst: %llu beats past the length, %llu sent after the flush\n",
              static_cast<unsigned long long>(extra),
              static_cast<unsigned long long>(env.bench.phy.stray_beats_sent - sent));
  env.sb.check_equal("CNT_STRAY after the length error", env.sb.read(RYG_CNT_STRAY) - counted,
                     strays);

  // The next job counts none of them
  env.bench.phy.flush_trailing_beats = 0;
  env.sb.write(RYG_WATCHDOG, 0);
  const uint32_t settled = env.sb.read(RYG_CNT_STRAY);
  env.run(short_job(env));
  env.sb.check_equal("CNT_STRAY after the next job", env.sb.read(RYG_CNT_STRAY), settled);
});

// ----------------------------------------------------------------------------
// Class-map read error while the pending restore runs
// ----------------------------------------------------------------------------
TestRegistration map_error_in_restore("map_error_in_restore", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  env.sb.write(RYG_WATCHDOG, 300);

  // A timeout leaves the restore pending
  ryg::Descriptor first = short_job(env);
  const size_t target = env.bench.dies.reads.size() + 3;
  env.bench.monitors.push_back([&]() {
    if (env.bench.dies.reads.size() >= target) env.bench.dies[0].set_rb_stuck(true);
  });
  env.sb.push(first);
  env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  env.bench.monitors.clear();
  env.bench.dies[0].set_rb_stuck(false);
  env.expect(env.status() & RYG_STATUS_RESTORE_PEND, "RESTORE_PEND clear after a timeout");
  env.sb.write(RYG_WATCHDOG, 0);

  // The restore crawls, and page 0's map turns to errors once three of its
  // entries are in
  ryg::Descriptor desc = classified_job(env);
  desc.pages = 1;
  env.write_class_maps(desc);
  slow_map_reads(env, 120, 140);
  env.bench.phy.cmd_ready_probability = 0.03;
  const size_t first_entry = env.bench.phy.entries.size();
  bool armed = false;
  env.bench.monitors.push_back([&]() {
    if (!armed && env.bench.phy.entries.size() >= first_entry + 3) {
      env.bench.mem.add_error_range(map_address(desc, 0), map_last_byte(desc, 0), false, true);
      armed = true;
    }
  });
  const uint64_t pushed = env.bench.cycle;
  env.sb.push(desc);
  env.sb.push(short_job(env));
  bool error_seen = env.bench.run_until([&]() {
    return env.bench.phy.first_flush_from(pushed) != 0;
  }, 200000);
  env.expect(error_seen, "no flush after the map read error");
  env.bench.monitors.clear();
  const uint64_t flush = env.bench.phy.first_flush_from(pushed);
  env.bench.phy.cmd_ready_probability = 1.0;

  const size_t start = marker_entry(env, first_entry, kStartMarker, 0);
  const bool restore_done =
      marker_entry(env, first_entry, kEndMarker, 0) < env.bench.phy.entries.size() &&
      env.bench.phy.entries[marker_entry(env, first_entry, kEndMarker, 0)].cycle <= flush;
  size_t restore_entries = 0;
  for (size_t index = first_entry; index < env.bench.phy.entries.size(); ++index)
    restore_entries += env.bench.phy.entries[index].cycle <= flush;
  std::printf("map read error flush in cycle %llu with %zu restore entries accepted, restore %s\n",
              static_cast<unsigned long long>(flush), restore_entries,
              restore_done ? "complete" : "cut");
  env.expect(!restore_done && restore_entries > 0,
             "the map read error did not meet the pending restore in progress");

  JobOptions options = failed_with(RYG_STATUS_AXI_READ_ERROR);
  options.started = start < env.bench.phy.entries.size() &&
                    env.bench.phy.entries[start].cycle <= flush;
  env.sb.finish(options);
  env.bench.mem.clear_error_ranges();
  default_memory(env);
  const uint32_t state = env.status();
  env.expect(!(state & RYG_STATUS_HALTED), "queue halted after a read error in a restore");

  // The queued job runs the restore again
  const JobReport next = env.sb.finish();
  check_restore_ahead(env, next, flush);
  env.expect(!(env.status() & RYG_STATUS_RESTORE_PEND), "RESTORE_PEND set after the next job");
});

// ----------------------------------------------------------------------------
// PHY error while a job waits for a set
// ----------------------------------------------------------------------------
TestRegistration error_while_sets_held("error_while_sets_held", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  for (int job = 0; job < 2; ++job) {
    ryg::Descriptor desc = short_job(env);
    desc.hold = true;
    env.run(desc);
  }
  const uint32_t held = env.status();
  env.expect(RYG_STATUS_SET_STATE(held, 0) == RYG_SET_HELD &&
                 RYG_STATUS_SET_STATE(held, 1) == RYG_SET_HELD,
             format("STATUS %08x, both sets should be HELD", held));

  ryg::HistSet contents[2];
  for (int set = 0; set < 2; ++set) contents[set] = env.sb.read_set(set);

  // The die is stuck before the job's first ready wait
  constexpr uint32_t kWatchdog = 300;
  env.sb.write(RYG_WATCHDOG, kWatchdog);
  env.bench.dies[0].set_rb_stuck(true);
  const size_t entries = env.bench.phy.entries.size();
  ryg::Descriptor desc = short_job(env);
  env.sb.allow_writes(record_address(desc, 0), record_address(desc, RYG_MEM_JOB_RECORD_BEATS) - 1);
  const uint64_t pushed = env.bench.cycle;
  env.sb.push(desc);
  env.bench.run(10 * kWatchdog);
  const uint32_t state = env.status();
  const size_t issued = env.bench.phy.entries.size() - entries;
  std::printf("job waiting for a set: STATUS %08x, %zu PHY entries, completion %s\n", state,
              issued, (state & RYG_STATUS_COMP_VALID) ? "posted" : "not posted");

  // Both sets stay HELD with their contents whatever the job did
  auto check_held = [&](const char* when, int first_set) {
    const uint32_t now = env.status();
    for (int set = first_set; set < 2; ++set) {
      env.sb.check_equal(format("set %d state %s", set, when), RYG_STATUS_SET_STATE(now, set),
                         RYG_SET_HELD);
      const ryg::HistSet seen = env.sb.read_set(set);
      size_t wrong = 0;
      for (int bin = 0; bin < ryg::kBins; ++bin)
        wrong += (seen.a[bin] != contents[set].a[bin]) + (seen.b[bin] != contents[set].b[bin]);
      wrong += (seen.above_a != contents[set].above_a) + (seen.above_b != contents[set].above_b);
      env.expect(wrong == 0, format("held set %d %s: %zu counts changed", set, when, wrong));
    }
  };

  if (state & RYG_STATUS_COMP_VALID) {
    // The job ran its templates while it waited and timed out without a set
    const uint32_t lo = env.sb.read(RYG_COMP_LO);
    const uint32_t hi = env.sb.read(RYG_COMP_HI);
    std::printf("completion %08x %08x\n", lo, hi);
    env.sb.check_equal("job_id", RYG_COMP_JOB_ID(lo), desc.job_id);
    env.sb.check_equal("status", RYG_COMP_STATUS(lo), RYG_STATUS_PHY_TIMEOUT);
    env.sb.check_equal("set_used with both sets HELD", RYG_COMP_SET_USED(lo), 0);
    env.sb.check_equal("held", RYG_COMP_HELD(lo), 0);
    env.sb.check_equal("pages_done", RYG_COMP_PAGES(hi), 0);
    env.sb.check_equal("valley_valid", RYG_COMP_VALLEY_VALID(hi), 0);
    env.expect(issued > 0, "completion of a waiting job with no PHY entry");
    env.expect(!(state & (RYG_STATUS_HALTED | RYG_STATUS_RESTORE_PEND)),
               format("STATUS %08x after a timeout ahead of any level change", state));
    check_held("after the timeout", 0);
    env.expect(wait_axi_quiet(env), "AXI never quiet");
    const uint64_t address = record_address(desc, 0);
    env.expect(env.bench.mem.written_since(address, pushed), "job record never written");
    const uint64_t beat = env.bench.mem.read(address);
    env.sb.check_equal("job record beat 0", beat,
                       desc.job_id | (uint64_t(RYG_STATUS_PHY_TIMEOUT) << kRecordStatusShift));

    JobOptions options = failed_with(RYG_STATUS_PHY_TIMEOUT);
    options.set_acquired = 0;
    options.started = marker_entry(env, entries, kStartMarker, 0) < env.bench.phy.entries.size();
    const JobReport report = env.sb.finish(options);
    env.expect(report.reads.empty(), format("%zu pages read by a job with no set",
                                            report.reads.size()));
    check_held("after the completion", 0);

    // Set 0 is released, the next job takes it and set 1 keeps its contents
    env.bench.dies[0].set_rb_stuck(false);
    env.sb.write(RYG_WATCHDOG, 0);
    env.sb.release_set(0);
    const JobReport next = env.run(short_job(env));
    env.sb.check_equal("set of the next job", RYG_COMP_SET_INDEX(next.comp_lo), 0);
    check_held("after the next job", 1);
    return;
  }

  // The job waits with no PHY error until a set is released
  env.expect(issued == 0 || env.bench.phy.flush_cycles.empty() ||
                 env.bench.phy.flush_cycles.back() < pushed,
             "PHY error while waiting without a completion");
  env.expect(state & RYG_STATUS_JOB_ACTIVE, format("STATUS %08x, job not active", state));
  check_held("while the job waits", 0);
  env.sb.release_set(0);
  env.sb.finish(failed_with(RYG_STATUS_PHY_TIMEOUT));
  env.bench.dies[0].set_rb_stuck(false);
  env.sb.write(RYG_WATCHDOG, 0);
  env.run(short_job(env));
});

}  // namespace
}  // namespace tb
