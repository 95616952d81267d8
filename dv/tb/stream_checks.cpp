// ============================================================================
// stream_checks.cpp
// Bin readback and counter checks of the random streams
// ============================================================================

#include "stream_checks.h"

#include <algorithm>

#include "ryg_rls_regs.h"

namespace tb {

namespace {

const char* state_name(int state) {
  static const char* const kNames[4] = {"FREE", "FILL", "DRAIN", "HELD"};
  return kNames[state & 3];
}

int sample_key(int set, int context, int bin) { return (set << 10) | (context << 9) | bin; }

bool delivered_whole(const PhyBurst& burst) {
  return burst.complete && !burst.flushed &&
         burst.beats.size() == static_cast<size_t>(burst.beats_asked);
}

uint32_t saturate(uint64_t value) {
  return static_cast<uint32_t>(std::min<uint64_t>(value, ryg::kBinMax));
}

}  // namespace

// ----------------------------------------------------------------------------
// Bin readback
// ----------------------------------------------------------------------------
uint32_t BinReadback::value_of(const ryg::HistSet& hist, int context, int bin) {
  if (bin == ryg::kBins) return context ? hist.above_b : hist.above_a;
  return context ? hist.b[bin] : hist.a[bin];
}

std::string BinReadback::where(const Sample& sample) {
  const std::string what = sample.bin == ryg::kBins ? std::string("above-range count")
                                                    : format("bin %d", sample.bin - 128);
  return format("set %d %c %s read in cycles %llu to %llu (%s to %s, job %llu)", sample.set,
                sample.context ? 'B' : 'A', what.c_str(),
                static_cast<unsigned long long>(sample.start),
                static_cast<unsigned long long>(sample.end), state_name(sample.state_before),
                state_name(sample.state_after), static_cast<unsigned long long>(sample.job));
}

void BinReadback::unjudged(const std::string& reason, uint64_t count) {
  if (count) unjudged_[reason] += count;
}

// Bins near the offsets the dies read last are the ones being updated
int BinReadback::pick_bin(Rng& rng, int set, int context) {
  const auto& reads = env_.bench.dies.reads;
  const double pick = rng.uniform();
  if (pick < 0.15) return ryg::kBins;
  if (pick < 0.45) {
    std::vector<int> same;
    for (int key : recent_)
      if ((key >> 9) == ((set << 1) | context)) same.push_back(key & 0x1FF);
    if (!same.empty()) return same[static_cast<size_t>(rng.range(0, same.size() - 1))];
  }
  if (pick < 0.85 && !reads.empty()) {
    const int back = static_cast<int>(rng.range(0, std::min<int64_t>(3, reads.size() - 1)));
    int bin = reads[reads.size() - 1 - back].offset + 128;
    if (rng.chance(0.3)) bin += static_cast<int>(rng.range(-2, 2));
    return std::min(ryg::kBins - 1, std::max(0, bin));
  }
  return static_cast<int>(rng.range(0, ryg::kBins - 1));
}

void BinReadback::sample(Rng& rng) {
  Scoreboard& sb = env_.sb;
  Bench& bench = env_.bench;

  // Every read sits between two STATUS reads
  const int count = static_cast<int>(rng.range(2, 4));
  uint64_t bracket_start = bench.cycle;
  uint32_t before = sb.read(RYG_STATUS);
  Sample previous;
  bool again = false;
  for (int k = 0; k < count; ++k) {
    int filling = -1;
    for (int set = 0; set < 2; ++set)
      if (static_cast<int>(RYG_STATUS_SET_STATE(before, set)) == ryg::SET_FILL) filling = set;
    Sample read;
    if (again) {
      read.set = previous.set;
      read.context = previous.context;
      read.bin = previous.bin;
    } else {
      read.set = filling >= 0 && rng.chance(0.7) ? filling : static_cast<int>(rng.range(0, 1));
      read.context = rng.chance(0.7) ? 0 : 1;
      read.bin = pick_bin(rng, read.set, read.context);
    }
    recent_.push_back(sample_key(read.set, read.context, read.bin));
    if (recent_.size() > 8) recent_.erase(recent_.begin());
    read.start = bench.cycle;
    read.value = sb.read(read.bin == ryg::kBins ? RYG_ABOVE(read.set, read.context)
                                                : RYG_HIST(read.set, read.context, read.bin));
    read.end = bench.cycle;
    const uint32_t after = sb.read(RYG_STATUS);
    read.bracket_start = bracket_start;
    read.bracket_end = bench.cycle;
    note(read, before, after);

    // Some time for the bins to move before the next read, which may read a
    // filling bin again
    again = read.set == filling && rng.chance(0.5);
    previous = read;
    if (again || rng.chance(0.5)) {
      bench.run(static_cast<uint64_t>(rng.range(1, 400)));
      bracket_start = bench.cycle;
      before = sb.read(RYG_STATUS);
    } else {
      bracket_start = read.end;
      before = after;
    }
  }
  settle_idle();
}

// The job that posts next is the only one that can touch a set in between
void BinReadback::note(Sample& read, uint32_t before, uint32_t after) {
  ++reads_;
  const uint64_t job_before = reported_ + RYG_STATUS_COMP_COUNT(before);
  const uint64_t job_after = reported_ + RYG_STATUS_COMP_COUNT(after);
  if (job_before != job_after) {
    unjudged("a completion was posted around the read");
    return;
  }
  read.state_before = static_cast<int>(RYG_STATUS_SET_STATE(before, read.set));
  read.state_after = static_cast<int>(RYG_STATUS_SET_STATE(after, read.set));
  read.job = job_before;
  read.idle = !(before & RYG_STATUS_JOB_ACTIVE) && !(after & RYG_STATUS_JOB_ACTIVE) &&
              RYG_STATUS_DESC_COUNT(before) == 0 && RYG_STATUS_DESC_COUNT(after) == 0;
  pending_.push_back(read);
}

BinReadback::Fill BinReadback::describe_fill(const JobReport& report) const {
  const ryg::Descriptor& desc = report.desc;
  const ryg::Expected& expected = report.expected;
  const auto& bursts = env_.bench.phy.bursts;
  const auto& entries = env_.bench.phy.entries;
  Fill fill;
  fill.report = &report;
  fill.aborted = expected.status == ryg::STATUS_ABORTED;
  for (uint64_t cycle : aborts_)
    if (cycle <= report.completion_cycle) fill.abort_cycle = cycle;

  // Bursts of the job. Only a read that completes updates the set, and one
  // that delivered every beat but that the model did not count may have
  // completed all the same.
  std::vector<int> counted;
  for (const auto& page : report.reads)
    for (const ObservedRead& read : page) counted.push_back(read.burst);
  std::sort(counted.begin(), counted.end());
  if (report.first_entry >= 0) {
    fill.phy_known = true;
    for (size_t index = 0; index < bursts.size(); ++index) {
      const PhyBurst& burst = bursts[index];
      if (burst.status || burst.entry < report.first_entry || burst.entry >= report.end_entry)
        continue;
      const uint64_t accepted = entries[static_cast<size_t>(burst.entry)].cycle;
      if (!fill.has_dout || accepted < fill.first_dout) fill.first_dout = accepted;
      fill.has_dout = true;
      const bool read =
          std::binary_search(counted.begin(), counted.end(), static_cast<int>(index));
      if (read || !delivered_whole(burst)) continue;
      if (!fill.partial || burst.last_cycle < fill.partial_first)
        fill.partial_first = burst.last_cycle;
      fill.partial = true;
    }
  }

  // Counts of every read the model counted, by the cycle of its last beat
  for (size_t page = 0; page < report.reads.size() && page < expected.pages.size(); ++page) {
    const auto& counts = expected.pages[page].counts;
    for (size_t read = 0; read < report.reads[page].size() && read < counts.size(); ++read) {
      const PhyBurst& burst = bursts[static_cast<size_t>(report.reads[page][read].burst)];
      fill.reads.push_back({burst.last_cycle, &counts[read]});
    }
  }
  std::sort(fill.reads.begin(), fill.reads.end(),
            [](const auto& left, const auto& right) { return left.first < right.first; });
  const std::vector<int> offsets = ryg::Model::level_offsets(desc);
  fill.last_offset = offsets.empty() ? 0 : offsets.back();

  // A set reaches DRAIN only after the last read, so an aborted job that had
  // read every page left the model's contents there before the abort
  fill.final_known = expected.hist_known ||
                     (fill.aborted && !fill.partial && expected.pages_done == desc.pages);
  return fill;
}

// Largest value the bin can hold by the end of the read: the updates of every
// read whose last beat had arrived
uint64_t BinReadback::upper_bound(const Fill& fill, const Sample& sample, bool& bounded) const {
  const ryg::Expected& expected = fill.report->expected;
  bounded = true;
  if (fill.partial && fill.partial_first <= sample.end) {
    if (fill.aborted) {
      bounded = false;
      return 0;
    }
    return value_of(expected.hist, sample.context, sample.bin);
  }
  uint64_t sum = 0;
  for (const auto& read : fill.reads) {
    if (read.first > sample.end) break;
    const ryg::ReadCounts& counts = *read.second;
    if (sample.bin == ryg::kBins) {
      sum += sample.context ? counts.above_b : counts.above_a;
      continue;
    }
    if (sample.bin == counts.bin_offset + 128)
      sum += sample.context ? counts.binned_b : counts.binned_a;
    if (sample.bin == fill.last_offset + 128) sum += sample.context ? counts.last_b : counts.last_a;
  }
  return saturate(sum);
}

void BinReadback::judge_settled(const Sample& sample, const Contents& contents,
                                const char* rule) {
  if (!contents.known) {
    unjudged(contents.unknown);
    return;
  }
  ++judged_[rule];
  const uint32_t want = value_of(contents.hist, sample.context, sample.bin);
  if (sample.value != want)
    env_.sb.fail(format("%s: %u, expected %u (%s)", where(sample).c_str(), sample.value, want,
                        rule));
}

void BinReadback::judge_fill(const Sample& sample, const Fill& fill) {
  if (!fill.phy_known) {
    unjudged("no PHY record of the filling job");
    return;
  }
  if (fill.aborted && fill.abort_cycle && sample.end >= fill.abort_cycle) {
    unjudged("read after the abort of the filling job");
    return;
  }

  // The clear is done by the first DOUT, and until then the bin may still
  // hold the value of the previous fill
  const bool cleared = fill.has_dout && fill.first_dout < sample.start;
  const Contents& old = contents_[sample.set];
  if (!cleared && !old.known) {
    unjudged(format("read before the clear, %s", old.unknown));
    return;
  }
  bool bounded = true;
  const uint64_t upper = upper_bound(fill, sample, bounded);
  if (!cleared && !bounded) {
    unjudged("read during the clear of an aborted fill");
    return;
  }
  const uint32_t old_value = old.known ? value_of(old.hist, sample.context, sample.bin) : 0;
  ++judged_[!cleared ? "fill before the clear" : bounded ? "fill bounded" : "fill rising only"];
  if (bounded && sample.value > upper && (cleared || sample.value != old_value))
    env_.sb.fail(format("%s: %u, above the %llu that the job's reads so far can give%s",
                        where(sample).c_str(), sample.value,
                        static_cast<unsigned long long>(upper),
                        cleared ? "" : format(" and not the previous %u", old_value).c_str()));

  // Reads after the clear never go down
  if (!cleared) return;
  const int key = sample_key(sample.set, sample.context, sample.bin);
  const auto seen = fill_values_.find(key);
  if (seen != fill_values_.end()) ++rising_checks_;
  if (seen != fill_values_.end() && sample.value < seen->second)
    env_.sb.fail(format("%s: %u, below the %u read earlier in the same fill",
                        where(sample).c_str(), sample.value, seen->second));
  fill_values_[key] = std::max(sample.value, seen == fill_values_.end() ? 0u : seen->second);
}

void BinReadback::judge(const Sample& sample, const JobReport* report, const Fill* fill) {
  const int before = sample.state_before;
  const int after = sample.state_after;
  const std::string states = before == after ? format("exact in %s", state_name(before))
                                             : format("exact in %s to %s", state_name(before),
                                                      state_name(after));

  // No job ran around the read
  if (report == nullptr) {
    if (before == ryg::SET_FILL || before == ryg::SET_DRAIN || after == ryg::SET_FILL ||
        after == ryg::SET_DRAIN) {
      env_.sb.fail(format("%s with no job active or queued", where(sample).c_str()));
      return;
    }
    judge_settled(sample, contents_[sample.set], states.c_str());
    return;
  }

  const ryg::Expected& expected = report->expected;
  const bool filling = before == ryg::SET_FILL || after == ryg::SET_FILL;
  const bool draining = before == ryg::SET_DRAIN || after == ryg::SET_DRAIN;
  if (!expected.set_used || expected.set_index != sample.set) {
    if (filling || draining) {
      env_.sb.fail(format("%s while job %04x, which did not take the set, ran",
                          where(sample).c_str(), report->desc.job_id));
      return;
    }
    judge_settled(sample, contents_[sample.set], states.c_str());
    return;
  }

  // The running job took this set
  if (filling) {
    judge_fill(sample, *fill);
    return;
  }
  bool done = draining;
  if (!done) {
    if (!fill->phy_known) {
      unjudged("no PHY record of the filling job");
      return;
    }
    if (!fill->has_dout) {
      unjudged("the filling job ended before its first DOUT");
      return;
    }
    if (fill->first_dout >= sample.bracket_start && fill->first_dout <= sample.bracket_end) {
      unjudged("a whole fill inside the read");
      return;
    }
    done = fill->first_dout < sample.bracket_start;
  }
  if (!done) {
    judge_settled(sample, contents_[sample.set], states.c_str());
    return;
  }
  if (!fill->final_known) {
    unjudged("set contents undefined after an aborted fill");
    return;
  }
  Contents final_contents;
  final_contents.hist = expected.hist;
  final_contents.known = true;
  judge_settled(sample, final_contents, states.c_str());
}

// Reads with no job around them need only the jobs posted before
void BinReadback::settle_idle() {
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (it->idle && it->job == reported_) {
      judge(*it, nullptr, nullptr);
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }
}

void BinReadback::job_finished(const JobReport& report) {
  settle_idle();
  const ryg::Expected& expected = report.expected;
  bool waiting = false;
  for (const Sample& read : pending_) waiting = waiting || (!read.idle && read.job == reported_);
  Fill fill;
  if (waiting && expected.set_used) fill = describe_fill(report);
  fill_values_.clear();
  for (auto it = pending_.begin(); it != pending_.end();) {
    if (!it->idle && it->job == reported_) {
      judge(*it, &report, &fill);
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }

  // The set as the job left it
  if (expected.set_used) {
    Contents& contents = contents_[expected.set_index & 1];
    contents.hist = expected.hist;
    contents.known = expected.hist_known;
    contents.unknown = "set contents undefined after an aborted fill";
  }
  ++reported_;
  settle_idle();
}

void BinReadback::abort_written(uint64_t cycle) { aborts_.push_back(cycle); }

void BinReadback::block_reset() {
  settle_idle();
  unjudged("jobs dropped by a reset", pending_.size());
  pending_.clear();
  for (Contents& contents : contents_) contents = Contents();
}

void BinReadback::print_figures() {
  settle_idle();
  unjudged("no completion taken after the read", pending_.size());
  pending_.clear();
  uint64_t judged = 0;
  std::string rules;
  for (const auto& entry : judged_) {
    judged += entry.second;
    rules += format(", %s %llu", entry.first.c_str(),
                    static_cast<unsigned long long>(entry.second));
  }
  std::printf("readback: %llu bin reads, %llu judged%s\n", static_cast<unsigned long long>(reads_),
              static_cast<unsigned long long>(judged), rules.c_str());
  std::printf("readback: %llu fill reads compared with an earlier read of the same bin\n",
              static_cast<unsigned long long>(rising_checks_));
  for (const auto& entry : unjudged_)
    std::printf("readback: %llu not judged, %s\n", static_cast<unsigned long long>(entry.second),
                entry.first.c_str());
}

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------
namespace {

// Last beat of a read against the flush cycle of its stop
constexpr uint64_t kReadCompletes = 13;
constexpr uint64_t kReadDropped   = 4;

// The CMD write returns two cycles after its SETUP cycle
constexpr uint64_t kApbWriteCycles  = 2;
constexpr uint64_t kAbortFlushDelay = 3;

}  // namespace

void CounterLedger::cleared() {
  pages_ = 0;
  reads_ = Interval();
  stray_base_ = env_.bench.phy.stray_beats_sent;
  burst_base_ = env_.bench.phy.bursts.size();
}

void CounterLedger::job_finished(const JobReport& report) {
  Interval reads;
  switch (RYG_COMP_STATUS(report.comp_lo)) {
    case RYG_STATUS_OK:
    case RYG_STATUS_AXI_WRITE_ERROR:
      reads.low = reads.high = report.expected.reads_done;
      break;
    case RYG_STATUS_INVALID_DESCRIPTOR:
    case RYG_STATUS_FLUSHED:
      break;
    default:
      stopped_job(report, reads);
      break;
  }
  pages_ += RYG_COMP_PAGES(report.comp_hi);
  reads_.low += reads.low;
  reads_.high += reads.high;
}

// Reads of a job that an abort or error stopped, from the flush cycle
void CounterLedger::stopped_job(const JobReport& report, Interval& reads) {
  Bench& bench = env_.bench;
  Scoreboard& sb = env_.sb;
  const ryg::Descriptor& desc = report.desc;
  const unsigned status = RYG_COMP_STATUS(report.comp_lo);
  const uint64_t pages_done = RYG_COMP_PAGES(report.comp_hi);
  ++stopped_jobs_;
  if (report.first_entry < 0) {
    sb.check_equal(format("job %04x stopped before its start, pages_done", desc.job_id),
                   pages_done, 0);
    return;
  }

  // Bursts that delivered every beat, up to the first that did not
  const auto& entries = bench.phy.entries;
  std::vector<const PhyBurst*> delivered;
  const PhyBurst* broken = nullptr;
  for (const PhyBurst& burst : bench.phy.bursts) {
    if (burst.status || burst.entry < report.first_entry || burst.entry >= report.end_entry ||
        broken)
      continue;
    if (delivered_whole(burst)) delivered.push_back(&burst);
    else broken = &burst;
  }

  // The first flush after the job's first entry is the one of its stop
  const uint64_t start = entries[static_cast<size_t>(report.first_entry)].cycle;
  const auto& flushes = bench.phy.flush_cycles;
  const auto found = std::upper_bound(flushes.begin(), flushes.end(), start);
  if (found == flushes.end() || *found > report.completion_cycle) {
    if (!delivered.empty() || broken)
      sb.fail(format("job %04x ended with status %u and no flush after its start", desc.job_id,
                     status));
    reads.high = delivered.size();
    return;
  }
  const uint64_t flush = *found;
  size_t certain = 0;
  size_t open = 0;
  for (const PhyBurst* burst : delivered) {
    const uint64_t ahead = flush > burst->last_cycle ? flush - burst->last_cycle : 0;
    if (ahead >= kReadCompletes) ++certain;
    else if (ahead > kReadDropped) ++open;
  }

  // A length error keeps exactly the reads before the beat that broke the rule
  if (status == RYG_STATUS_PHY_LENGTH) {
    if (broken == nullptr || broken->fault_cycle == 0) {
      sb.fail(format("job %04x ended PHY_LENGTH with no burst that broke the length rule",
                     desc.job_id));
    } else {
      certain = 0;
      for (const PhyBurst* burst : delivered) certain += burst->last_cycle < broken->fault_cycle;
      open = 0;
    }
  }
  if (status == RYG_STATUS_ABORTED) {
    uint64_t setup = 0;
    for (uint64_t cycle : abort_setups_)
      if (cycle <= report.completion_cycle) setup = cycle;
    if (setup && flush == setup + kAbortFlushDelay) ++aborts_on_time_;
    if (setup && flush != setup + kAbortFlushDelay)
      std::printf("counters: job %04x aborted with SETUP in cycle %llu, flush in cycle %llu\n",
                  desc.job_id, static_cast<unsigned long long>(setup),
                  static_cast<unsigned long long>(flush));
  }
  reads.low = certain;
  reads.high = certain + open;

  // Pages count when their last read completes
  Interval pages;
  if (desc.order != ryg::ORDER_BISECTING) {
    const uint64_t per_page = static_cast<uint64_t>(desc.levels) * desc.repeat;
    pages.low = reads.low / per_page;
    pages.high = reads.high / per_page;
    if (status == RYG_STATUS_ABORTED) {
      reads.low = std::max(reads.low, pages_done * per_page);
      reads.high = std::min(reads.high, pages_done * per_page + per_page - 1);
    }
  } else {
    // A row change shows where a bisecting page ended, and the last page seen
    // may or may not have ended
    for (size_t index = 0; index < delivered.size(); ++index) {
      const bool last_of_row = index + 1 < delivered.size() &&
                               delivered[index + 1]->row != delivered[index]->row;
      const bool final_read = index + 1 == delivered.size();
      if (last_of_row && index < reads.low) ++pages.low;
      if ((last_of_row || final_read) && index < reads.high) ++pages.high;
    }
  }
  if (pages_done < pages.low || pages_done > pages.high)
    sb.fail(format("job %04x ended with status %u and pages_done %llu, the flush in cycle %llu "
                   "leaves %llu to %llu pages",
                   desc.job_id, status, static_cast<unsigned long long>(pages_done),
                   static_cast<unsigned long long>(flush),
                   static_cast<unsigned long long>(pages.low),
                   static_cast<unsigned long long>(pages.high)));

  // The job record of a failed job holds what the job added to the counters
  const uint64_t head = desc.result_base + RYG_MEM_JOB_RECORD;
  if (status != RYG_STATUS_ABORTED && bench.mem.written_since(head, start) &&
      !bench.mem.write_failed(head))
    sb.check_equal(format("job %04x pages_done in its job record", desc.job_id),
                   (bench.mem.read(head) >> 32) & 0xFFFF, pages_done);
  const uint64_t record = head + 8;
  if (status != RYG_STATUS_ABORTED && bench.mem.written_since(record, start) &&
      !bench.mem.write_failed(record)) {
    const uint64_t recorded = bench.mem.read(record) & 0xFFFFFFFFull;
    if (recorded < reads.low || recorded > reads.high)
      sb.fail(format("job %04x ended with status %u and reads_done %llu in its job record, the "
                     "flush in cycle %llu leaves %llu to %llu reads",
                     desc.job_id, status, static_cast<unsigned long long>(recorded),
                     static_cast<unsigned long long>(flush),
                     static_cast<unsigned long long>(reads.low),
                     static_cast<unsigned long long>(reads.high)));
    reads.low = reads.high = recorded;
  }
  if (reads.high > reads.low) reads_open_ += reads.high - reads.low;
}

void CounterLedger::abort_written(uint64_t cycle) {
  abort_setups_.push_back(cycle - kApbWriteCycles);
}

void CounterLedger::block_reset() { cleared(); }

// A beat is stray when it transfers in a flush cycle, past the length of its
// burst, or outside any burst, which the PHY counts as it sends them
uint64_t CounterLedger::stray_beats() const {
  const PhyModel& phy = env_.bench.phy;
  uint64_t count = phy.stray_beats_sent - stray_base_;
  for (size_t index = burst_base_; index < phy.bursts.size(); ++index) {
    const PhyBurst& burst = phy.bursts[index];
    const size_t asked = static_cast<size_t>(burst.beats_asked);
    if (burst.beats.empty()) continue;
    if (burst.beats.size() > asked)
      count += burst.beats.size() - asked;
    else if (std::binary_search(phy.flush_cycles.begin(), phy.flush_cycles.end(),
                                burst.last_cycle))
      ++count;
  }
  return count;
}

void CounterLedger::check() {
  Scoreboard& sb = env_.sb;
  sb.check_equal("CNT_STALL", sb.read(RYG_CNT_STALL), 0);
  sb.check_equal("CNT_PAGES", sb.read(RYG_CNT_PAGES), pages_ & 0xFFFFFFFFull);
  const uint64_t reads = sb.read(RYG_CNT_READS);
  if (reads_.low == reads_.high) {
    sb.check_equal("CNT_READS", reads, reads_.low & 0xFFFFFFFFull);
  } else {
    if (reads < reads_.low || reads > reads_.high)
      sb.fail(format("CNT_READS is %llu, the flush rule allows %llu to %llu",
                     static_cast<unsigned long long>(reads),
                     static_cast<unsigned long long>(reads_.low),
                     static_cast<unsigned long long>(reads_.high)));
  }
  const uint64_t stray = stray_beats();
  sb.check_equal("CNT_STRAY", sb.read(RYG_CNT_STRAY), stray & 0xFFFFFFFFull);
  std::printf("counters: pages %llu, reads %llu of %llu to %llu, stray %llu (%llu sent outside "
              "bursts)\n",
              static_cast<unsigned long long>(pages_), static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(reads_.low),
              static_cast<unsigned long long>(reads_.high),
              static_cast<unsigned long long>(stray),
              static_cast<unsigned long long>(env_.bench.phy.stray_beats_sent - stray_base_));
  std::printf("counters: %llu stopped jobs, %llu reads left open by their flush, %llu abort "
              "flushes in the third cycle after SETUP, since the start\n",
              static_cast<unsigned long long>(stopped_jobs_),
              static_cast<unsigned long long>(reads_open_),
              static_cast<unsigned long long>(aborts_on_time_));
}

}  // namespace tb
