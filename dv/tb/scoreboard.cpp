// ============================================================================
// scoreboard.cpp
// Job bookkeeping and comparison with the reference model
// ============================================================================

#include "scoreboard.h"

#include <algorithm>

#include "ryg_rls_regs.h"

namespace tb {

namespace {

const char* status_name(unsigned status) {
  static const char* const kNames[16] = {"OK",         "INVALID_DESCRIPTOR", "ABORTED",
                                         "FLUSHED",    "PHY_TIMEOUT",        "PHY_LENGTH",
                                         "AXI_WRITE_ERROR", "AXI_READ_ERROR"};
  const char* name = kNames[status & 15];
  return name ? name : "reserved";
}

std::string describe_completion(uint32_t lo, uint32_t hi) {
  const ryg::Completion comp = ryg::Completion::unpack(lo, hi);
  return format("id %04x %s set %d used %d held %d sat %d valley %d/%d bisect %d/%d pages %u",
                comp.job_id, status_name(static_cast<unsigned>(comp.status)), comp.set_index,
                comp.set_used, comp.held, comp.saturated, comp.valley, comp.valley_valid,
                comp.bisect_level, comp.bisect_found, comp.pages_done);
}

uint32_t conducting_count(const std::vector<uint64_t>& beats, bool polarity) {
  const uint64_t invert = polarity ? ~0ull : 0ull;
  uint32_t count = 0;
  for (uint64_t beat : beats) count += static_cast<uint32_t>(__builtin_popcountll(beat ^ invert));
  return count;
}

// An abort does not undo an LLR pass that had finished. Such a pass ran after
// the last read, so the valley is the model's over every page of the job.
void keep_finished_llr(const ryg::Descriptor& desc, ryg::Expected& expected) {
  if (!desc.llr || !expected.set_used || !expected.mismatch.empty() ||
      expected.pages_done != desc.pages)
    return;
  expected.llr = ryg::llr_unit(expected.hist, ryg::Model::level_offsets(desc), desc.valley_width,
                               desc.soft_step);
  expected.completion.valley = expected.llr.valley;
  expected.completion.valley_valid = expected.llr.valid;
  expected.completion.pack(expected.comp_lo, expected.comp_hi);
}

// An abort before the rejection is posted turns it into ABORTED
ryg::Expected aborted_invalid_job(const ryg::Model& model, const ryg::Descriptor& desc) {
  ryg::Expected expected = model.invalid_job(desc);
  expected.status = ryg::STATUS_ABORTED;
  expected.completion.status = ryg::STATUS_ABORTED;
  expected.completion.pack(expected.comp_lo, expected.comp_hi);
  return expected;
}

}  // namespace

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
void Scoreboard::fail(const std::string& message) {
  ++failures_;
  bench_.errors.add("check", format("cycle %llu: %s",
                                    static_cast<unsigned long long>(bench_.cycle),
                                    message.c_str()));
}

void Scoreboard::check_equal(const std::string& what, uint64_t seen, uint64_t expected) {
  if (seen != expected)
    fail(format("%s is %llx, expected %llx", what.c_str(), static_cast<unsigned long long>(seen),
                static_cast<unsigned long long>(expected)));
}

uint32_t Scoreboard::read(uint32_t address) {
  bool error = false;
  const uint32_t value = bench_.apb.read(address, &error);
  if (error) fail(format("PSLVERR on read of %04x", address));
  return value;
}

void Scoreboard::write(uint32_t address, uint32_t data) {
  if (bench_.apb.write(address, data)) fail(format("PSLVERR on write of %04x", address));
}

void Scoreboard::load_tables(const TableImage& image) {
  tables_ = image;
  for (unsigned index = 0; index < RYG_LEVEL_ENTRIES; ++index) {
    write(RYG_LEVEL_W0(index), image.level_word0[index]);
    write(RYG_LEVEL_W1(index), image.level_word1[index]);
  }
  for (unsigned mode = 0; mode < RYG_MODE_ENTRIES; ++mode) write(RYG_MODE(mode), image.mode_word[mode]);
  for (unsigned entry = 0; entry < RYG_TEMPLATE_ENTRIES; ++entry)
    write(RYG_TEMPLATE(entry), image.templates[entry]);

  // Read back, reserved bits read as zero
  for (unsigned index = 0; index < RYG_LEVEL_ENTRIES; ++index) {
    check_equal(format("LEVEL[%u] word 0", index), read(RYG_LEVEL_W0(index)),
                image.level_word0[index]);
    check_equal(format("LEVEL[%u] word 1", index), read(RYG_LEVEL_W1(index)),
                image.level_word1[index]);
  }
  for (unsigned mode = 0; mode < RYG_MODE_ENTRIES; ++mode)
    check_equal(format("MODE[%u]", mode), read(RYG_MODE(mode)), image.mode_word[mode]);
  for (unsigned entry = 0; entry < RYG_TEMPLATE_ENTRIES; ++entry)
    check_equal(format("TEMPLATE[%u]", entry), read(RYG_TEMPLATE(entry)), image.templates[entry]);
}

ryg::LevelEntry Scoreboard::level_entry(const ryg::Descriptor& desc) const {
  const int index = ryg::level_table_index(desc.mode, desc.level);
  if (index < 0) return ryg::LevelEntry();
  return ryg::LevelEntry::from_words(tables_.level_word0[index], tables_.level_word1[index]);
}

// ----------------------------------------------------------------------------
// Jobs
// ----------------------------------------------------------------------------
bool Scoreboard::push(const ryg::Descriptor& desc, bool expect_refused) {
  uint32_t words[12];
  desc.to_words(words);
  for (unsigned word = 0; word < RYG_DESC_WORDS; ++word) write(RYG_DESC(word), words[word]);

  Ticket ticket;
  ticket.desc = desc;
  ticket.level = level_entry(desc);
  ticket.valid = model_.descriptor_valid(desc, ticket.level);
  const int index = ryg::level_table_index(desc.mode, desc.level);
  if (index >= 0 && !expect_refused) {
    for (const Ticket& queued : queue_)
      if (queued.desc.target == desc.target && queued.valid && ticket.valid &&
          ryg::level_table_index(queued.desc.mode, queued.desc.level) != index)
        throw TestAbort("test setup: queued jobs sense two levels of one die");
    if (ticket.valid) bench_.dies[static_cast<int>(desc.target)].set_sense_level(index);
  }

  ticket.push_cycle = bench_.cycle;
  const bool refused = bench_.apb.write(RYG_CMD, RYG_CMD_PUSH);
  if (expect_refused) {
    if (!refused) fail(format("push of job %04x accepted, expected PSLVERR", desc.job_id));
    return refused;
  }
  if (refused) {
    fail(format("push of job %04x refused", desc.job_id));
    return refused;
  }
  queue_.push_back(ticket);
  return refused;
}

bool Scoreboard::wait_completion(uint32_t& lo, uint32_t& hi, uint64_t limit) {
  const uint64_t until = bench_.cycle + limit;
  while (bench_.cycle < until) {
    if (read(RYG_STATUS) & RYG_STATUS_COMP_VALID) {
      lo = read(RYG_COMP_LO);
      hi = read(RYG_COMP_HI);
      command(RYG_CMD_POP);
      return true;
    }
    bench_.run(8);
  }
  return false;
}

void Scoreboard::release_set(int set) {
  command(set == 0 ? RYG_CMD_RELEASE_SET0 : RYG_CMD_RELEASE_SET1);
  model_.release_set(set);
}

void Scoreboard::note_block_reset() {
  model_.reset();
  queue_.clear();
  entry_cursor_ = bench_.phy.entries.size();
  burst_cursor_ = bench_.phy.bursts.size();
}

void Scoreboard::gather(const Ticket& ticket, JobReport& report, bool partial_allowed,
                        uint64_t stop_cycle) {
  const ryg::Descriptor& desc = ticket.desc;
  const auto& entries = bench_.phy.entries;
  const auto& bursts = bench_.phy.bursts;

  // Entries of this job run from its start marker to the next one
  size_t start = entries.size();
  for (size_t index = entry_cursor_; index < entries.size(); ++index) {
    const PhyEntry& entry = entries[index];
    if (entry.kind == RYG_PHY_TIMING && entry.arg == kStartMarker &&
        entry.target == static_cast<int>(desc.target)) {
      start = index;
      break;
    }
  }
  if (start == entries.size()) {
    fail(format("job %04x: no job-start template reached the PHY", desc.job_id));
    return;
  }
  size_t end = entries.size();
  for (size_t index = start + 1; index < entries.size(); ++index)
    if (entries[index].kind == RYG_PHY_TIMING && entries[index].arg == kStartMarker) {
      end = index;
      break;
    }
  entry_cursor_ = end;
  report.first_entry = static_cast<int>(start);
  report.end_entry = static_cast<int>(end);

  const bool bisecting = desc.order == ryg::ORDER_BISECTING;
  const size_t reads_per_page = static_cast<size_t>(desc.levels) * desc.repeat;
  while (burst_cursor_ < bursts.size() && bursts[burst_cursor_].entry < static_cast<int>(start))
    ++burst_cursor_;
  for (; burst_cursor_ < bursts.size() && bursts[burst_cursor_].entry < static_cast<int>(end);
       ++burst_cursor_) {
    const PhyBurst& burst = bursts[burst_cursor_];
    if (burst.beats_asked != static_cast<int>(desc.page_beats))
      fail(format("job %04x: DOUT of %d beats, page_beats is %u", desc.job_id, burst.beats_asked,
                  desc.page_beats));
    if (burst.read < 0) {
      fail(format("job %04x: DOUT with no page read", desc.job_id));
      continue;
    }
    const ReadEvent& event = bench_.dies.reads[static_cast<size_t>(burst.read)];
    const bool complete = burst.complete && !burst.flushed &&
                          burst.beats.size() == static_cast<size_t>(burst.beats_asked) &&
                          (stop_cycle == 0 || burst.last_cycle < stop_cycle);
    if (!complete) {
      if (!partial_allowed)
        fail(format("job %04x: DOUT of row %06x ended after %zu of %d beats", desc.job_id,
                    event.row, burst.beats.size(), burst.beats_asked));
      continue;
    }

    const bool new_page = report.pages.empty() || report.reads.back().back().row != event.row ||
                          (!bisecting && report.pages.back().reads.size() >= reads_per_page);
    if (new_page) {
      ryg::PageObs page;
      if (desc.classify) {
        const uint64_t base = desc.ref_base + report.pages.size() * desc.ref_stride;
        for (uint32_t word = 0; word < desc.page_beats * 2; ++word)
          page.class_map.push_back(bench_.mem.read(base + 8ull * word));
      }
      report.pages.push_back(page);
      report.reads.emplace_back();
    }
    const uint32_t page_index = static_cast<uint32_t>(report.pages.size() - 1);
    if (event.row != desc.page_row(page_index) || event.column != desc.column ||
        event.target != static_cast<int>(desc.target))
      fail(format("job %04x page %u: read of target %d row %06x column %04x, expected target %u "
                  "row %06x column %04x",
                  desc.job_id, page_index, event.target, event.row, event.column, desc.target,
                  desc.page_row(page_index), desc.column));
    ryg::ReadObs obs;
    obs.offset = event.offset;
    obs.beats = burst.beats;
    report.pages.back().reads.push_back(obs);
    ObservedRead observed;
    observed.burst = static_cast<int>(burst_cursor_);
    observed.row = event.row;
    observed.offset = event.offset;
    observed.complete = true;
    report.reads.back().push_back(observed);
  }
}

JobReport Scoreboard::finish(const JobOptions& options) {
  JobReport report;
  if (queue_.empty()) {
    fail("finish() with no job pending");
    report.ok = false;
    return report;
  }
  const Ticket ticket = queue_.front();
  queue_.pop_front();
  report.desc = ticket.desc;
  const int failures_before = failures_;

  if (!wait_completion(report.comp_lo, report.comp_hi, options.limit))
    throw TestAbort(format("no completion for job %04x within %llu cycles", ticket.desc.job_id,
                           static_cast<unsigned long long>(options.limit)));
  report.completion_cycle = bench_.cycle;

  // Expectation
  const ryg::Descriptor& desc = ticket.desc;
  if (options.ending == Ending::kFlushed) {
    report.expected = model_.flush_job(desc);
  } else if (!ticket.valid) {
    report.expected = options.ending == Ending::kAborted ? aborted_invalid_job(model_, desc)
                                                         : model_.invalid_job(desc);
  } else {
    if (options.started)
      gather(ticket, report, options.ending != Ending::kNormal, options.stop_cycle);
    if (options.ending == Ending::kFailed) {
      report.expected = model_.run_job_failed(desc, ticket.level, report.pages,
                                              options.failed_status, options.set_acquired != 0);
    } else if (options.ending == Ending::kAborted) {
      bool acquired = options.set_acquired > 0;
      if (options.set_acquired < 0)
        acquired = desc.order != ryg::ORDER_BISECTING && report.first_entry >= 0 &&
                   std::any_of(bench_.phy.bursts.begin(), bench_.phy.bursts.end(),
                               [&](const PhyBurst& burst) {
                                 return burst.entry >= report.first_entry &&
                                        burst.entry < report.end_entry;
                               });
      report.expected = model_.abort_job(desc, ticket.level, report.pages, acquired);
      if (RYG_COMP_VALLEY_VALID(report.comp_hi)) keep_finished_llr(desc, report.expected);
    } else if (options.failed_status != 0) {
      report.expected = model_.run_job_failed(desc, ticket.level, report.pages,
                                              options.failed_status);
    } else {
      report.expected = model_.run_job(desc, ticket.level, report.pages);
    }
  }
  const ryg::Expected& expected = report.expected;

  // Completion
  if (report.comp_lo != expected.comp_lo || report.comp_hi != expected.comp_hi)
    fail(format("job %04x completion {%s}, expected {%s}", desc.job_id,
                describe_completion(report.comp_lo, report.comp_hi).c_str(),
                describe_completion(expected.comp_lo, expected.comp_hi).c_str()));
  if (!expected.mismatch.empty())
    fail(format("job %04x: model: %s", desc.job_id, expected.mismatch.c_str()));

  // Applied offsets, read by read
  for (size_t page = 0; page < report.reads.size(); ++page) {
    const std::vector<int> none;
    const std::vector<int>& want = page < expected.offsets.size() ? expected.offsets[page] : none;
    for (size_t read = 0; read < report.reads[page].size(); ++read) {
      ++offsets_checked;
      const int seen = report.reads[page][read].offset;
      if (read >= want.size())
        fail(format("job %04x page %zu read %zu at offset %d is one read too many", desc.job_id,
                    page, read, seen));
      else if (seen != want[read])
        fail(format("job %04x page %zu read %zu: die offset %d, expected %d", desc.job_id, page,
                    read, seen, want[read]));
    }
    if (options.ending == Ending::kNormal && report.reads[page].size() != want.size())
      fail(format("job %04x page %zu: %zu reads, expected %zu", desc.job_id, page,
                  report.reads[page].size(), want.size()));
  }
  if (options.ending == Ending::kNormal && ticket.valid && report.reads.size() != desc.pages)
    fail(format("job %04x: %zu pages read, expected %u", desc.job_id, report.reads.size(),
                desc.pages));

  if (ticket.valid && options.ending != Ending::kFlushed) {
    compare_memory(ticket, options, report);
    check_invariants(ticket, options, report);
    measure_gaps(ticket, report);
    if (options.ending == Ending::kNormal) check_level_changes(ticket, report);
  }

  report.ok = failures_ == failures_before;
  std::printf("job %04x %-18s pages %u reads %u set %d%s  %s\n", desc.job_id,
              status_name(RYG_COMP_STATUS(report.comp_lo)), RYG_COMP_PAGES(report.comp_hi),
              expected.reads_done, RYG_COMP_SET_INDEX(report.comp_lo),
              RYG_COMP_SET_USED(report.comp_lo) ? "" : " (none)", report.ok ? "ok" : "MISMATCH");
  std::fflush(stdout);
  return report;
}

// ----------------------------------------------------------------------------
// Host memory
// ----------------------------------------------------------------------------
void Scoreboard::compare_memory(const Ticket& ticket, const JobOptions& options,
                                JobReport& report) {
  // Status field of the job record when it may differ from the completion
  constexpr uint64_t kStatusField = 0xFull << 16;
  const uint64_t record = ticket.desc.result_base + RYG_MEM_JOB_RECORD;
  auto found = report.expected.mem.find(record);
  if (found != report.expected.mem.end() && options.record_status >= 0)
    found->second = (found->second & ~kStatusField) |
                    (static_cast<uint64_t>(options.record_status & 0xF) << 16);
  const uint64_t record_status = found == report.expected.mem.end()
                                     ? 0
                                     : found->second & kStatusField;

  const ryg::Expected& expected = report.expected;
  size_t wrong = 0, missing = 0;
  for (const auto& word : expected.mem) {
    const uint64_t address = word.first;
    expected_addresses_.insert(address);
    if (bench_.mem.written_since(address, ticket.push_cycle)) {
      uint64_t seen = bench_.mem.read(address);
      if (address == record && options.record_status_alt >= 0 &&
          (seen & kStatusField) == static_cast<uint64_t>(options.record_status_alt & 0xF) << 16)
        seen = (seen & ~kStatusField) | record_status;
      const std::string message = expected.check_word(address, seen);
      if (!message.empty() && ++wrong <= 8)
        fail(format("job %04x: %s", ticket.desc.job_id, message.c_str()));
    } else if (expected.mem_complete && !bench_.mem.write_failed(address)) {
      if (++missing <= 8)
        fail(format("job %04x: word at %llx (offset %llx) never written", ticket.desc.job_id,
                    static_cast<unsigned long long>(address),
                    static_cast<unsigned long long>(address - ticket.desc.result_base)));
    }
  }
  if (wrong > 8 || missing > 8)
    fail(format("job %04x: %zu wrong and %zu missing result words in all", ticket.desc.job_id,
                wrong, missing));
}

void Scoreboard::check_unexpected_writes() {
  size_t stray = 0;
  for (const AxiWrite& write : bench_.mem.write_log) {
    if (expected_addresses_.count(write.address)) continue;
    bool allowed = false;
    for (const auto& range : allowed_)
      allowed = allowed || (write.address >= range.first && write.address <= range.second);
    if (!allowed && ++stray <= 8)
      fail(format("unexpected write of %llx at %llx in cycle %llu",
                  static_cast<unsigned long long>(write.data),
                  static_cast<unsigned long long>(write.address),
                  static_cast<unsigned long long>(write.cycle)));
  }
}

// ----------------------------------------------------------------------------
// Histogram readback and invariants
// ----------------------------------------------------------------------------
ryg::HistSet Scoreboard::read_set(int set) {
  ryg::HistSet hist;
  for (int bin = 0; bin < ryg::kBins; ++bin) {
    hist.a[bin] = read(RYG_HIST(set, 0, bin));
    hist.b[bin] = read(RYG_HIST(set, 1, bin));
  }
  hist.above_a = read(RYG_ABOVE(set, 0));
  hist.above_b = read(RYG_ABOVE(set, 1));
  return hist;
}

void Scoreboard::check_llr_registers(const ryg::Expected& expected) {
  const ryg::LlrResult& llr = expected.llr;
  check_equal("LLR_VALLEY", read(RYG_LLR_VALLEY), (static_cast<uint32_t>(llr.valley) & 0xFF) | 0x100);
  uint32_t soft0 = 0, soft1 = 0;
  for (int k = 0; k < 4; ++k) soft0 |= (static_cast<uint32_t>(llr.soft[k]) & 0xFF) << (8 * k);
  for (int k = 4; k < 7; ++k) soft1 |= (static_cast<uint32_t>(llr.soft[k]) & 0xFF) << (8 * (k - 4));
  check_equal("LLR_SOFT0", read(RYG_LLR_SOFT0), soft0);
  check_equal("LLR_SOFT1", read(RYG_LLR_SOFT1), soft1);
  check_equal("LLR_FLAGS", read(RYG_LLR_FLAGS), llr.zero_a | (static_cast<uint32_t>(llr.zero_b) << 8));
  for (int region = 0; region < ryg::kRegions; ++region) {
    const std::string message = expected.check_llr_register(region, read(RYG_LLR(region)));
    if (!message.empty()) fail(format("LLR_%d: %s", region, message.c_str()));
  }
}

void Scoreboard::check_invariants(const Ticket& ticket, const JobOptions& options,
                                  JobReport& report) {
  const ryg::Descriptor& desc = ticket.desc;
  const ryg::Expected& expected = report.expected;
  const bool full = options.ending == Ending::kNormal && report.pages.size() == desc.pages;

  // Cells sampled into each context
  uint64_t cells_a = 0, cells_b = 0;
  for (const ryg::PageObs& page : report.pages) {
    if (!desc.classify) {
      cells_a += 64ull * desc.page_beats;
      continue;
    }
    for (uint64_t word : page.class_map)
      for (int cell = 0; cell < 32; ++cell) {
        const uint64_t cls = (word >> (2 * cell)) & 3;
        cells_a += cls == 0;
        cells_b += cls == 1;
      }
  }
  auto check_sums = [&](const ryg::HistSet& hist, const char* where) {
    uint64_t sum_a = hist.above_a, sum_b = hist.above_b;
    for (int bin = 0; bin < ryg::kBins; ++bin) {
      sum_a += hist.a[bin];
      sum_b += hist.b[bin];
    }
    if (sum_a != cells_a || sum_b != cells_b)
      fail(format("job %04x %s: context sums %llu and %llu, cells sampled %llu and %llu",
                  desc.job_id, where, static_cast<unsigned long long>(sum_a),
                  static_cast<unsigned long long>(sum_b),
                  static_cast<unsigned long long>(cells_a),
                  static_cast<unsigned long long>(cells_b)));
  };

  // Set read back through APB
  const int set = static_cast<int>(RYG_COMP_SET_INDEX(report.comp_lo));
  if (options.readback && expected.set_used && expected.hist_known) {
    report.readback = read_set(set);
    report.readback_done = true;
    size_t wrong = 0;
    for (int bin = 0; bin <= ryg::kBins; ++bin)
      for (int context = 0; context < 2; ++context) {
        const uint32_t seen = bin == ryg::kBins
                                  ? (context ? report.readback.above_b : report.readback.above_a)
                                  : (context ? report.readback.b[bin] : report.readback.a[bin]);
        const uint32_t want = bin == ryg::kBins
                                  ? (context ? expected.hist.above_b : expected.hist.above_a)
                                  : (context ? expected.hist.b[bin] : expected.hist.a[bin]);
        if (seen != want && ++wrong <= 8)
          fail(format("job %04x set %d context %c %s %d: %u, expected %u", desc.job_id, set,
                      context ? 'B' : 'A', bin == ryg::kBins ? "above" : "bin",
                      bin == ryg::kBins ? 0 : bin - 128, seen, want));
      }
    if (full) check_sums(report.readback, "readback");
  }

  // Histogram dump sums, when no burst of the dump got an error response
  const uint64_t dump_base = desc.result_base + RYG_MEM_HIST_DUMP;
  bool dump_stored = true;
  for (int beat = 0; beat <= ryg::kBins && dump_stored; ++beat)
    dump_stored = !bench_.mem.write_failed(dump_base + 8ull * beat);
  if (full && desc.hist_dump && expected.set_used && dump_stored) {
    ryg::HistSet dump;
    const uint64_t base = dump_base;
    for (int bin = 0; bin < ryg::kBins; ++bin) {
      const uint64_t word = bench_.mem.read(base + 8ull * bin);
      dump.a[bin] = static_cast<uint32_t>(word);
      dump.b[bin] = static_cast<uint32_t>(word >> 32);
    }
    const uint64_t above = bench_.mem.read(base + 8ull * ryg::kBins);
    dump.above_a = static_cast<uint32_t>(above);
    dump.above_b = static_cast<uint32_t>(above >> 32);
    check_sums(dump, "dump");
  }

  // LLR registers
  if (options.llr_registers && expected.llr.valid) check_llr_registers(expected);

  // Page blocks
  const bool bisecting = desc.order == ryg::ORDER_BISECTING;
  const uint64_t window_bytes = desc.window ? RYG_MEM_WINDOW_BYTES : 0;
  const uint64_t slots = bisecting ? RYG_BISECT_LEVEL_SLOTS : desc.levels;
  const uint64_t block_bytes =
      window_bytes + (desc.read_records ? RYG_MEM_RECORD_BYTES * (1 + slots * desc.repeat) : 0);
  for (size_t page = 0; page < report.pages.size(); ++page) {
    const uint64_t block = desc.result_base + RYG_MEM_PAGE_BLOCKS + page * block_bytes;
    const ryg::PageObs& obs = report.pages[page];

    // Conducting count of each read record against the delivered beats
    if (desc.read_records) {
      for (size_t read = 0; read < obs.reads.size(); ++read) {
        const uint64_t address = block + window_bytes + RYG_MEM_RECORD_BYTES * (1 + read) + 8;
        if (!bench_.mem.written_since(address, ticket.push_cycle)) continue;
        const uint32_t recorded = static_cast<uint32_t>(bench_.mem.read(address));
        const uint32_t counted = conducting_count(obs.reads[read].beats, ticket.level.polarity);
        if (recorded != counted)
          fail(format("job %04x page %zu read %zu: record says %u conducting, beats hold %u",
                      desc.job_id, page, read, recorded, counted));
      }
    }

    // Window record of every cell is its first conducting read in level order
    const bool page_done = page < expected.pages.size() && expected.pages[page].complete;
    if (desc.window && page_done && bench_.mem.written_since(block, ticket.push_cycle)) {
      const uint64_t invert = ticket.level.polarity ? ~0ull : 0ull;
      size_t wrong = 0;
      for (int beat = 0; beat < 256; ++beat) {
        // An aborted job may stop between bursts, so only whole window words are judged here
        uint64_t word[10];
        bool whole = true;
        for (int k = 0; k < 10; ++k) {
          const uint64_t address = block + 8ull * (10 * beat + k);
          whole = whole && bench_.mem.written_since(address, ticket.push_cycle);
          word[k] = bench_.mem.read(address);
        }
        if (!whole) continue;
        for (int cell = 0; cell < 64; ++cell) {
          int lowest = 1000;
          for (const ryg::ReadObs& read : obs.reads)
            if (((read.beats[desc.window_start + beat] ^ invert) >> cell) & 1)
              lowest = std::min(lowest, read.offset);
          const unsigned want = lowest == 1000 ? 0u : (0x100u | (static_cast<unsigned>(lowest) & 0xFF));
          const int bit = 10 * cell;
          uint64_t record = word[bit / 64] >> (bit % 64);
          if (bit % 64 > 54) record |= word[bit / 64 + 1] << (64 - bit % 64);
          if ((record & 0x1FF) != want && ++wrong <= 4)
            fail(format("job %04x page %zu window cell %d: record %03llx, first conducting %03x",
                        desc.job_id, page, beat * 64 + cell,
                        static_cast<unsigned long long>(record & 0x3FF), want));
        }
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Level changes and the closing restore
// ----------------------------------------------------------------------------
void Scoreboard::check_level_changes(const Ticket& ticket, const JobReport& report) {
  const ryg::Descriptor& desc = ticket.desc;
  if (report.first_entry < 0 || report.reads.empty()) return;
  const auto& entries = bench_.phy.entries;
  const auto& features = bench_.dies.features;
  const int target = static_cast<int>(desc.target);
  const int index = ryg::level_table_index(desc.mode, desc.level);
  auto changes_between = [&](uint64_t after, uint64_t before, int* last_offset) {
    int count = 0;
    for (const FeatureEvent& feature : features)
      if (feature.target == target && feature.cycle > after && feature.cycle < before) {
        ++count;
        if (feature.level_index != index)
          fail(format("job %04x: level change of level-table entry %d, expected %d",
                      desc.job_id, feature.level_index, index));
        if (last_offset) *last_offset = feature.offset;
      }
    return count;
  };

  // One level change before the first read and before every read at a new
  // offset, none before a repeat
  uint64_t previous_cycle = entries[static_cast<size_t>(report.first_entry)].cycle;
  int previous_offset = 0;
  bool first = true;
  for (size_t page = 0; page < report.reads.size(); ++page) {
    for (size_t read = 0; read < report.reads[page].size(); ++read) {
      const PhyBurst& burst = bench_.phy.bursts[static_cast<size_t>(report.reads[page][read].burst)];
      const ReadEvent& event = bench_.dies.reads[static_cast<size_t>(burst.read)];
      const int wanted = page < report.expected.offsets.size() &&
                                 read < report.expected.offsets[page].size()
                             ? report.expected.offsets[page][read]
                             : event.offset;
      const int changes = changes_between(previous_cycle, event.cycle, nullptr);
      const int expected_changes = first || wanted != previous_offset ? 1 : 0;
      if (changes != expected_changes)
        fail(format("job %04x page %zu read %zu: %d level changes before it, expected %d",
                    desc.job_id, page, read, changes, expected_changes));
      previous_cycle = event.cycle;
      previous_offset = wanted;
      first = false;
    }
  }

  // The restore to offset 0 and the job-end template follow the last read
  const uint64_t end_cycle = static_cast<size_t>(report.end_entry) < entries.size()
                                 ? entries[static_cast<size_t>(report.end_entry)].cycle
                                 : bench_.cycle;
  int restored = 1;
  const int changes = changes_between(previous_cycle, end_cycle, &restored);
  bool end_template = false;
  for (int entry = report.first_entry; entry < report.end_entry; ++entry)
    end_template = end_template || (entries[static_cast<size_t>(entry)].kind == RYG_PHY_TIMING &&
                                    entries[static_cast<size_t>(entry)].arg == kEndMarker &&
                                    entries[static_cast<size_t>(entry)].cycle > previous_cycle);
  if (changes != 1 || restored != 0 || !end_template)
    fail(format("job %04x: after the last read %d level changes (last to %d), end template %s",
                desc.job_id, changes, restored, end_template ? "seen" : "missing"));
}

// ----------------------------------------------------------------------------
// Figures
// ----------------------------------------------------------------------------
void Scoreboard::measure_gaps(const Ticket& ticket, const JobReport& report) {
  const auto& entries = bench_.phy.entries;
  const auto& bursts = bench_.phy.bursts;
  std::vector<ObservedRead> sequence;
  for (const auto& page : report.reads) sequence.insert(sequence.end(), page.begin(), page.end());
  for (size_t index = 0; index + 1 < sequence.size(); ++index) {
    if (sequence[index].offset == sequence[index + 1].offset) continue;
    const PhyBurst& burst = bursts[static_cast<size_t>(sequence[index].burst)];
    const size_t next = static_cast<size_t>(burst.entry) + 1;
    if (next >= entries.size()) continue;
    const uint64_t raw = entries[next].cycle - burst.last_cycle;
    uint64_t gap = raw;

    // The PHY accepts an entry only when it can start it, so a cycle in which
    // an idle PHY refused the presented entry is the PHY's delay, not the block's
    if (gap_excludes_phy_refusals) {
      const auto& refused = bench_.phy.refused_cycles;
      const auto first = std::upper_bound(refused.begin(), refused.end(), burst.last_cycle);
      const auto last = std::lower_bound(refused.begin(), refused.end(), entries[next].cycle);
      gap -= static_cast<uint64_t>(std::max<std::ptrdiff_t>(last - first, 0));
    }
    largest_gap = std::max(largest_gap, gap);
    largest_raw_gap = std::max(largest_raw_gap, raw);
    ++gap_samples;
    if (ticket.desc.order == ryg::ORDER_BISECTING) {
      largest_bisect_gap = std::max(largest_bisect_gap, gap);
      ++bisect_gap_samples;
    }
  }
}

void Scoreboard::print_figures() const {
  std::printf("figure stall_cycles %llu (target 0)\n",
              static_cast<unsigned long long>(bench_.phy.stall_cycles));
  std::printf("figure last_beat_to_next_level %llu cycles over %llu level changes (target 16)\n",
              static_cast<unsigned long long>(largest_gap),
              static_cast<unsigned long long>(gap_samples));
  if (gap_excludes_phy_refusals)
    std::printf("figure last_beat_to_next_level_raw %llu cycles with PHY refusals\n",
                static_cast<unsigned long long>(largest_raw_gap));
  std::printf("figure level_changes %llu\n", static_cast<unsigned long long>(gap_samples));
  if (bisect_gap_samples)
    std::printf("figure bisect_last_beat_to_next_level %llu cycles over %llu level changes\n",
                static_cast<unsigned long long>(largest_bisect_gap),
                static_cast<unsigned long long>(bisect_gap_samples));
  std::printf("figure offsets_checked %llu\n", static_cast<unsigned long long>(offsets_checked));
}

}  // namespace tb
