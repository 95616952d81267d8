// ============================================================================
// tests_random.cpp
// Random job streams checked job by job
// ============================================================================

#include <algorithm>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "ryg_rls_regs.h"
#include "stream_checks.h"
#include "test_env.h"

namespace tb {
namespace {

constexpr uint64_t kAbortIdleTarget = 32;
constexpr uint64_t kFlushAfterEvent = 8;
constexpr size_t kCompletionSlots = 16;
constexpr uint32_t kQueueDepth = 8;
constexpr uint64_t kJobBudget = 250000;
constexpr uint64_t kLargeJobBudget = 800000;
constexpr uint64_t kResultArea = 0x1000000;

const char* const kVendors[] = {"vendor_a", "vendor_b", "vendor_c"};

struct StreamOptions {
  bool aborts = false;
  bool resets = false;
};

struct PendingJob {
  ryg::Descriptor desc;
  bool valid = false;
  bool histogram = false;
  int level_index = -1;
  uint64_t estimate = 0;
};

std::string describe(const ryg::Descriptor& desc) {
  return format("target %u mode %u level %u order %u start %d step %u levels %u repeat %u "
                "pages %u beats %u window %d@%u records %d dump %d classify %d llr %d hold %d "
                "row %06x stride %06x",
                desc.target, desc.mode, desc.level, desc.order, desc.start, desc.step,
                desc.levels, desc.repeat, desc.pages, desc.page_beats, desc.window,
                desc.window_start, desc.read_records, desc.hist_dump, desc.classify, desc.llr,
                desc.hold, desc.row, desc.row_stride);
}

// ----------------------------------------------------------------------------
// Stream of jobs under random traffic
// ----------------------------------------------------------------------------
class Stream {
 public:
  Stream(TestEnv& env, const StreamOptions& options)
      : env_(env),
        bench_(env.bench),
        sb_(env.sb),
        rng_(env.rng),
        options_(options),
        readback_(env),
        counters_(env),
        irq_rng_(mix_seed(env.seed, 0x697271)) {}

  void run();

 private:
  // Segments
  void new_segment();
  void shape_traffic();
  void check_quiet();
  void flood();

  // Jobs
  ryg::Descriptor draw_job(bool& limit_case);
  void draw_offsets(ryg::Descriptor& desc, bool& limit_case);
  void draw_invalid(ryg::Descriptor& desc);
  uint64_t estimate(const ryg::Descriptor& desc) const;
  void fit_budget(ryg::Descriptor& desc, bool limit_case);
  int pick_target(int level_index);
  void make_room();
  void push(const ryg::Descriptor& desc);
  JobOptions options_for(size_t position) const;
  void finish_one();
  void finish_all();
  uint32_t wait_head();

  // Random actions
  void random_actions();
  void maybe_release();
  void run_into_job();
  void abort_now();
  void check_aborted_record(const JobReport& report);
  void reset_now();

  // Pending restore as the accepted PHY entries leave it
  void track_restore(uint64_t until_cycle);

  // Counters against the completed reads and pages
  void clear_counters();

  // Every completion the stream takes
  void note_finished(const JobReport& report);

  // Interrupt causes of a quiet block and the irq pin
  void check_interrupts();

  TestEnv& env_;
  Bench& bench_;
  Scoreboard& sb_;
  Rng& rng_;
  StreamOptions options_;
  std::deque<PendingJob> pending_;
  int jobs_total_ = 0;
  int jobs_pushed_ = 0;
  std::string vendor_;
  int rotate_ = 0;

  size_t restore_cursor_ = 0;
  bool restore_pending_ = false;

  uint64_t worst_abort_idle_ = 0;
  int aborts_ = 0;
  int resets_ = 0;
  int floods_ = 0;
  int releases_ = 0;
  int statuses_[8] = {};
  std::string limit_kind_;
  std::map<std::string, int> tally_;

  BinReadback readback_;
  CounterLedger counters_;

  Rng irq_rng_;
  uint32_t irq_mask_ = 0;
  int completions_since_clear_ = 0;
  uint64_t irq_stray_base_ = 0;
};

// ----------------------------------------------------------------------------
// Segments of one vendor and cell mode
// ----------------------------------------------------------------------------
void Stream::shape_traffic() {
  static const double kReady[] = {1.0, 0.9, 0.5, 0.2};
  static const double kGap[] = {0.0, 0.0, 0.05, 0.3, 0.6};
  PhyModel& phy = bench_.phy;
  phy.cmd_ready_probability = kReady[rng_.range(0, 3)];
  phy.gap_probability = kGap[rng_.range(0, 4)];
  phy.dout_latency = static_cast<int>(rng_.chance(0.5) ? 1 : rng_.range(2, 12));
  phy.flush_trailing_beats = rng_.chance(0.25) ? static_cast<int>(rng_.range(1, 3)) : 0;

  static const double kAxiReady[] = {1.0, 0.8, 0.5, 0.2};
  AxiMemory& mem = bench_.mem;
  mem.aw_ready_probability = kAxiReady[rng_.range(0, 3)];
  mem.w_ready_probability = kAxiReady[rng_.range(0, 3)];
  mem.ar_ready_probability = kAxiReady[rng_.range(0, 3)];
  mem.r_valid_probability = kAxiReady[rng_.range(0, 3)];
  switch (rng_.range(0, 2)) {
    case 0: mem.b_latency_min = mem.b_latency_max = 1; break;
    case 1: mem.b_latency_min = 1; mem.b_latency_max = 12; break;
    default: mem.b_latency_min = 20; mem.b_latency_max = 80; break;
  }
  switch (rng_.range(0, 2)) {
    case 0: mem.r_latency_min = mem.r_latency_max = 2; break;
    case 1: mem.r_latency_min = 2; mem.r_latency_max = 16; break;
    default: mem.r_latency_min = 30; mem.r_latency_max = 100; break;
  }
  std::printf("traffic: cmd_ready %.2f beat gaps %.2f dout latency %d trailing beats %d, "
              "aw %.1f w %.1f ar %.1f r %.1f, b latency %d-%d, r latency %d-%d\n",
              phy.cmd_ready_probability, phy.gap_probability, phy.dout_latency,
              phy.flush_trailing_beats, mem.aw_ready_probability, mem.w_ready_probability,
              mem.ar_ready_probability, mem.r_valid_probability, mem.b_latency_min,
              mem.b_latency_max, mem.r_latency_min, mem.r_latency_max);
}

void Stream::check_quiet() {
  // AXI settles after the last completion only when writes are still draining
  uint32_t state = env_.status();
  for (int poll = 0; poll < 20000 && (state & RYG_STATUS_AXI_BUSY); ++poll) {
    bench_.run(8);
    state = env_.status();
  }
  track_restore(bench_.cycle);
  const uint32_t busy = RYG_STATUS_ENGINE_BUSY | RYG_STATUS_AXI_BUSY | RYG_STATUS_JOB_ACTIVE |
                        RYG_STATUS_HALTED | RYG_STATUS_COMP_VALID;
  env_.expect(!(state & busy) && RYG_STATUS_DESC_COUNT(state) == 0 &&
                  RYG_STATUS_COMP_COUNT(state) == 0,
              format("STATUS %08x with every job popped", state));
  env_.expect(((state & RYG_STATUS_RESTORE_PEND) != 0) == restore_pending_,
              format("RESTORE_PEND is %d, the accepted entries leave it %d",
                     (state & RYG_STATUS_RESTORE_PEND) != 0, restore_pending_));
  for (int set = 0; set < 2; ++set)
    env_.expect(static_cast<int>(RYG_STATUS_SET_STATE(state, set)) == sb_.model().set_state(set),
                format("set %d in state %u, the model has %d", set,
                       RYG_STATUS_SET_STATE(state, set), sb_.model().set_state(set)));
}

void Stream::clear_counters() {
  sb_.command(RYG_CMD_CLEAR_COUNTERS);
  counters_.cleared();
}

void Stream::note_finished(const JobReport& report) {
  readback_.job_finished(report);
  counters_.job_finished(report);
}

void Stream::check_interrupts() {
  const uint32_t causes = sb_.read(RYG_IRQ_STATUS);
  const bool stray = bench_.phy.stray_beats_sent != irq_stray_base_;
  const uint32_t want = (completions_since_clear_ ? RYG_IRQ_COMPLETION : 0u) |
                        (stray ? RYG_IRQ_STRAY : 0u);

  // Beats between an abort and its flush may or may not count as stray
  const uint32_t judged = counters_.stray_known() ? 0x1Fu : 0x1Fu & ~RYG_IRQ_STRAY;
  sb_.check_equal("IRQ_STATUS of a quiet block", causes & judged, want & judged);
  env_.expect(bench_.irq == ((causes & irq_mask_) != 0),
              format("irq is %d with IRQ_STATUS %02x and IRQ_MASK %02x", bench_.irq, causes,
                     irq_mask_));

  // Clear every cause, then a new mask
  sb_.write(RYG_IRQ_STATUS, 0x1F);
  sb_.check_equal("IRQ_STATUS after the clear", sb_.read(RYG_IRQ_STATUS), 0);
  env_.expect(!bench_.irq, "irq high with IRQ_STATUS clear");
  completions_since_clear_ = 0;
  irq_stray_base_ = bench_.phy.stray_beats_sent;
  irq_mask_ = static_cast<uint32_t>(irq_rng_.range(0, 0x1F));
  sb_.write(RYG_IRQ_MASK, irq_mask_);
}

void Stream::new_segment() {
  finish_all();
  check_quiet();
  counters_.check();
  check_interrupts();
  if (restore_pending_) {
    sb_.command(RYG_CMD_DISCARD_RESTORE);
    restore_pending_ = false;
    env_.expect(!(env_.status() & RYG_STATUS_RESTORE_PEND), "DISCARD_RESTORE left it pending");
  }

  vendor_ = kVendors[rng_.range(0, 2)];
  const int mode = static_cast<int>(rng_.range(0, 3));
  rotate_ = rng_.chance(0.3) ? static_cast<int>(rng_.range(1, 127)) : 0;
  env_.configure(vendor_, mode, rotate_);
  std::printf("segment: %s mode %d templates rotated by %d\n", vendor_.c_str(), mode, rotate_);
  shape_traffic();
  clear_counters();
}

// Short jobs pushed without popping until every completion slot is taken
void Stream::flood() {
  ++floods_;
  const int level = static_cast<int>(rng_.range(0, mode_levels(env_.mode) - 1));
  const int index = level_index(env_.mode, level);
  std::printf("flood of short jobs on level-table entry %d\n", index);
  for (int set = 0; set < 2; ++set)
    if (sb_.model().set_state(set) == ryg::SET_HELD) sb_.release_set(set);
  while (pending_.size() < kCompletionSlots) {
    ryg::Descriptor desc = env_.descriptor();
    desc.level = static_cast<uint32_t>(level);
    desc.target = static_cast<uint32_t>(rng_.range(0, 3));
    desc.row = static_cast<uint32_t>(rng_.range(0, 0xFFFFFF));
    desc.order = static_cast<uint32_t>(rng_.range(0, 1));
    desc.levels = static_cast<uint32_t>(rng_.range(1, 4));
    desc.step = static_cast<uint32_t>(rng_.range(1, 8));
    desc.start = desc.order == ryg::ORDER_ASCENDING ? env_.profile.min_offset
                                                    : env_.profile.max_offset;
    desc.repeat = static_cast<uint32_t>(rng_.range(1, 2));
    desc.page_beats = static_cast<uint32_t>(rng_.range(1, 40));
    desc.read_records = rng_.chance(0.5);
    desc.hist_dump = rng_.chance(0.3);
    if (rng_.chance(0.1)) draw_invalid(desc);
    uint32_t state = env_.status();
    while (RYG_STATUS_DESC_COUNT(state) >= kQueueDepth) {
      bench_.run(16);
      state = env_.status();
    }
    push(desc);
  }

  // Every slot taken: the next push is refused and sets OVERFLOW
  bool full = false;
  for (int poll = 0; poll < 40000 && !full; ++poll) {
    const uint32_t state = env_.status();
    full = RYG_STATUS_COMP_COUNT(state) == kCompletionSlots;
    if (!full) bench_.run(16);
  }
  env_.expect(full, "completion queue never filled");
  const uint32_t state = env_.status();
  env_.expect(state & RYG_STATUS_QUEUE_FULL, format("QUEUE_FULL clear with 16 slots, STATUS %08x",
                                                    state));
  sb_.write(RYG_IRQ_STATUS, RYG_IRQ_OVERFLOW);
  ryg::Descriptor extra = env_.descriptor();
  extra.levels = 1;
  extra.page_beats = 8;
  sb_.push(extra, true);
  env_.expect(sb_.read(RYG_IRQ_STATUS) & RYG_IRQ_OVERFLOW, "OVERFLOW clear after a refused push");
  sb_.write(RYG_IRQ_STATUS, RYG_IRQ_OVERFLOW);
  std::printf("completion queue full, push refused\n");
  finish_all();
}

// ----------------------------------------------------------------------------
// Job draws
// ----------------------------------------------------------------------------
void Stream::draw_offsets(ryg::Descriptor& desc, bool& limit_case) {
  const int low = env_.profile.min_offset;
  const int high = env_.profile.max_offset;
  const int span = high - low;
  const bool ascending = desc.order == ryg::ORDER_ASCENDING;

  // Step from the fine to the coarse
  switch (rng_.range(0, 3)) {
    case 0: desc.step = 1; break;
    case 1: desc.step = static_cast<uint32_t>(rng_.range(1, 8)); break;
    case 2: desc.step = static_cast<uint32_t>(rng_.range(1, 64)); break;
    default: desc.step = static_cast<uint32_t>(rng_.range(1, 255)); break;
  }
  const int step = static_cast<int>(desc.step);
  const int most = std::min(256, span / step + 1);
  desc.levels = static_cast<uint32_t>(rng_.range(1, most));
  const int reach = static_cast<int>(desc.levels - 1) * step;

  limit_case = true;
  switch (rng_.range(0, 6)) {
    case 0:
      // Last visited level exactly on the vendor limit
      desc.start = ascending ? high - reach : low + reach;
      limit_kind_ = "limit_exact";
      break;
    case 1:
      // Last visited level past the limit by up to one step
      desc.start = ascending ? high - reach + static_cast<int>(rng_.range(1, step))
                             : low + reach - static_cast<int>(rng_.range(1, step));
      limit_kind_ = "limit_overshoot";
      break;
    case 2:
      // Start on the limit the sweep moves away from
      desc.start = ascending ? low : high;
      limit_kind_ = "limit_start";
      break;
    case 3:
      // Start on a signed limit, outside the range of the narrower vendors
      desc.start = rng_.chance(0.5) ? -128 : 127;
      limit_kind_ = desc.start < 0 ? "start_minus128" : "start_plus127";
      break;
    case 4:
      // Every offset of the range, one code apart
      desc.step = 1;
      desc.levels = static_cast<uint32_t>(std::min(256, span + 1));
      desc.start = ascending ? low : high;
      limit_kind_ = "limit_full_range";
      break;
    default:
      limit_case = false;
      limit_kind_.clear();
      desc.start = static_cast<int>(rng_.range(ascending ? low : low + reach,
                                               ascending ? high - reach : high));
      break;
  }

  // The start field holds -128 to +127 only
  desc.start = std::min(127, std::max(-128, desc.start));
}

void Stream::draw_invalid(ryg::Descriptor& desc) {
  switch (rng_.range(0, 11)) {
    case 0: desc.level = static_cast<uint32_t>(rng_.range(mode_levels(env_.mode), 15)); break;
    case 1: desc.order = 3; break;
    case 2: desc.pages = 0; break;
    case 3:
      desc.page_beats = rng_.chance(0.5) ? 0 : static_cast<uint32_t>(rng_.range(2561, 4095));
      break;
    case 4: desc.levels = rng_.chance(0.5) ? 0 : static_cast<uint32_t>(rng_.range(257, 511)); break;
    case 5: desc.repeat = rng_.chance(0.5) ? 0 : static_cast<uint32_t>(rng_.range(17, 31)); break;
    case 6: desc.step = 0; break;
    case 7:
      desc.llr = true;
      desc.classify = false;
      break;
    case 8:
      desc.order = ryg::ORDER_BISECTING;
      desc.hist_dump = true;
      break;
    case 9:
      desc.window = true;
      desc.window_start = desc.page_beats >= 256 ? desc.page_beats - 255 : 0;
      if (desc.page_beats >= 256 && rng_.chance(0.5)) desc.window_start = desc.page_beats;
      break;
    case 10: desc.result_base += 4; break;
    default:
      desc.classify = true;
      desc.ref_stride |= 4;
      break;
  }
}

ryg::Descriptor Stream::draw_job(bool& limit_case) {
  ryg::Descriptor desc = env_.descriptor();
  desc.level = static_cast<uint32_t>(rng_.range(0, mode_levels(env_.mode) - 1));
  const int pick = static_cast<int>(rng_.range(0, 99));
  desc.order = pick < 40 ? ryg::ORDER_ASCENDING
                         : pick < 75 ? ryg::ORDER_DESCENDING : ryg::ORDER_BISECTING;
  desc.row = static_cast<uint32_t>(rng_.chance(0.1) ? rng_.range(0xFFFFF0, 0xFFFFFF)
                                                    : rng_.range(0, 0xFFFFFF));
  desc.row_stride = static_cast<uint32_t>(rng_.chance(0.5) ? rng_.range(1, 4)
                                                           : rng_.range(1, 0xFFFFFF));

  // Page length, short and odd ones included
  switch (rng_.range(0, 5)) {
    case 0: desc.page_beats = static_cast<uint32_t>(rng_.range(1, 15)); break;
    case 1: desc.page_beats = static_cast<uint32_t>(rng_.range(16, 255)); break;
    case 2: desc.page_beats = 2560; break;
    case 3: desc.page_beats = 2324; break;
    default: desc.page_beats = static_cast<uint32_t>(rng_.range(256, 2560)); break;
  }
  if (rng_.chance(0.4) && desc.page_beats < 2560) desc.page_beats |= 1;
  const int page_pick = static_cast<int>(rng_.range(0, 9));
  desc.pages = page_pick < 5 ? 1 : page_pick < 7 ? 2 : page_pick < 9 ? 3 : 4;
  const int repeat_pick = static_cast<int>(rng_.range(0, 9));
  desc.repeat = static_cast<uint32_t>(repeat_pick < 5 ? 1 : repeat_pick < 8 ? rng_.range(2, 4)
                                                                            : rng_.range(5, 16));
  if (repeat_pick == 9 && rng_.chance(0.5)) {
    // The most repeats, on a short page so that the budget keeps them
    desc.repeat = 16;
    desc.page_beats = std::min(desc.page_beats, 64u);
  }

  limit_kind_.clear();
  if (desc.order == ryg::ORDER_BISECTING) {
    limit_case = false;
    const int low = env_.profile.min_offset;
    const int high = env_.profile.max_offset;
    desc.start = static_cast<int>(rng_.chance(0.3) ? (rng_.chance(0.5) ? low : high)
                                                   : rng_.range(low, high));
    desc.step = static_cast<uint32_t>(rng_.range(1, 255));
    desc.levels = static_cast<uint32_t>(rng_.range(1, 256));
    const uint32_t cells = 64 * desc.page_beats;
    desc.bisect_target = static_cast<uint32_t>(rng_.chance(0.1) ? (rng_.chance(0.5) ? 0 : cells)
                                                                : rng_.range(0, cells));
    desc.read_records = rng_.chance(0.5);
  } else {
    draw_offsets(desc, limit_case);
    desc.read_records = rng_.chance(0.5);
    desc.hist_dump = rng_.chance(0.5);
    desc.classify = rng_.chance(0.35);
    desc.llr = desc.classify && rng_.chance(0.7);
    desc.hold = rng_.chance(0.2);
    if (desc.page_beats >= 256 && rng_.chance(0.35)) {
      desc.window = true;
      const uint32_t last = desc.page_beats - 256;
      const int where = static_cast<int>(rng_.range(0, 2));
      desc.window_start = where == 0 ? 0 : where == 1 ? last
                                                      : static_cast<uint32_t>(rng_.range(0, last));
    }
  }
  desc.valley_width = static_cast<uint32_t>(rng_.range(0, 3));
  desc.column = 0;
  if (desc.page_beats <= ryg::kMaxPageBeats && rng_.chance(0.5))
    desc.column = 8 * static_cast<uint32_t>(rng_.range(0, ryg::kMaxPageBeats - desc.page_beats));
  desc.soft_step = static_cast<uint32_t>(rng_.chance(0.8) ? rng_.range(0, 16) : rng_.range(0, 255));
  const uint32_t map_bytes = (desc.page_beats * 16 + 7) & ~7u;
  desc.ref_stride = map_bytes + 8 * static_cast<uint32_t>(rng_.range(0, 64));
  if (rng_.chance(0.08)) draw_invalid(desc);
  return desc;
}

uint64_t Stream::estimate(const ryg::Descriptor& desc) const {
  if (!sb_.model().descriptor_valid(desc, sb_.level_entry(desc))) return 100;
  const PhyModel& phy = bench_.phy;
  const AxiMemory& mem = bench_.mem;
  const bool bisecting = desc.order == ryg::ORDER_BISECTING;
  const double reads = static_cast<double>(bisecting ? ryg::kBisectSlots : desc.levels) *
                       desc.repeat;
  double per_read = desc.page_beats / (1.0 - phy.gap_probability) + phy.dout_latency +
                    env_.profile.t_read + env_.profile.t_feat + 24 +
                    18 / phy.cmd_ready_probability;
  if (desc.read_records) per_read = std::max(per_read, 8 / mem.w_ready_probability);
  double per_page = reads * per_read;
  if (desc.window) per_page += 2560 / mem.w_ready_probability;
  if (desc.classify) per_page = std::max(per_page, 2.0 * desc.page_beats / mem.r_valid_probability);
  return static_cast<uint64_t>(desc.pages * per_page) + 2000;
}

void Stream::fit_budget(ryg::Descriptor& desc, bool limit_case) {
  const uint64_t budget = rng_.chance(0.1) ? kLargeJobBudget : kJobBudget;
  while (estimate(desc) > budget) {
    if (desc.pages > 1) {
      --desc.pages;
    } else if (desc.repeat > 1) {
      desc.repeat = (desc.repeat + 1) / 2;
    } else if (desc.page_beats > 1 && (limit_case || rng_.chance(0.5))) {
      desc.page_beats = std::max(1u, desc.page_beats / 2) | (desc.page_beats & 1);
      if (desc.window && desc.window_start + 256 > desc.page_beats) {
        desc.window = desc.page_beats >= 256;
        desc.window_start = desc.window ? desc.page_beats - 256 : 0;
      }
      desc.ref_stride = (desc.page_beats * 16 + 7) & ~7u;
    } else if (desc.levels > 1) {
      // Shorter sweeps keep the start, so the limit cases stay where drawn
      desc.levels = std::max(1u, desc.levels / 2);
    } else {
      break;
    }
  }
}

int Stream::pick_target(int level_index) {
  for (;;) {
    std::vector<int> free_targets;
    for (int target = 0; target < kTargets; ++target) {
      bool clash = false;
      for (const PendingJob& job : pending_)
        clash = clash || (job.valid && static_cast<int>(job.desc.target) == target &&
                          job.level_index != level_index);
      if (!clash) free_targets.push_back(target);
    }
    if (!free_targets.empty())
      return free_targets[static_cast<size_t>(
          rng_.range(0, static_cast<int64_t>(free_targets.size()) - 1))];
    finish_one();
  }
}

// A free descriptor slot and a free completion slot
void Stream::make_room() {
  while (pending_.size() >= kCompletionSlots) finish_one();
  for (;;) {
    const uint32_t state = env_.status();
    if (RYG_STATUS_DESC_COUNT(state) < kQueueDepth) return;
    if (pending_.empty()) {
      env_.expect(false, format("DESC_COUNT %u with no job pending", RYG_STATUS_DESC_COUNT(state)));
      return;
    }
    finish_one();
  }
}

void Stream::push(const ryg::Descriptor& desc) {
  PendingJob job;
  job.desc = desc;
  job.valid = sb_.model().descriptor_valid(desc, sb_.level_entry(desc));
  job.histogram = job.valid && desc.order != ryg::ORDER_BISECTING;
  job.level_index = ryg::level_table_index(desc.mode, desc.level);
  job.estimate = estimate(desc);
  if (job.valid && desc.classify) env_.write_class_maps(desc);
  std::printf("push job %04x %s: %s\n", desc.job_id, job.valid ? "valid" : "invalid",
              describe(desc).c_str());
  sb_.push(desc);
  pending_.push_back(job);
  ++jobs_pushed_;

  // What the stream reached
  if (!limit_kind_.empty()) ++tally_[limit_kind_ + (job.valid ? "" : "_rejected")];
  limit_kind_.clear();
  if (!job.valid) {
    ++tally_["rejected"];
    return;
  }
  static const char* const kOrders[] = {"ascending", "descending", "bisecting"};
  ++tally_[format("mode%u", desc.mode)];
  ++tally_[kOrders[desc.order]];
  ++tally_[vendor_];
  if (desc.page_beats < 16) ++tally_["beats_under_16"];
  if (desc.page_beats & 1) ++tally_["beats_odd"];
  if (desc.page_beats == ryg::kMaxPageBeats) ++tally_["beats_2560"];
  if (desc.repeat > 1) ++tally_["repeat_over_1"];
  if (desc.repeat == 16) ++tally_["repeat_16"];
  if (desc.pages > 1) ++tally_["pages_over_1"];
  if (desc.window) ++tally_["window"];
  if (desc.read_records) ++tally_["read_records"];
  if (desc.hist_dump) ++tally_["hist_dump"];
  if (desc.classify) ++tally_["classify"];
  if (desc.llr) ++tally_["llr"];
  if (desc.hold) ++tally_["hold"];
}

// ----------------------------------------------------------------------------
// Completions
// ----------------------------------------------------------------------------
JobOptions Stream::options_for(size_t position) const {
  // A later histogram job may take the set before it is read back, and a later
  // LLR pass overwrites the LLR registers
  const PendingJob& job = pending_[position];
  bool later_histogram = false;
  bool later_llr = false;
  for (size_t k = position + 1; k < pending_.size(); ++k) {
    later_histogram = later_histogram || pending_[k].histogram;
    later_llr = later_llr || (pending_[k].valid && pending_[k].desc.llr);
  }
  JobOptions options;
  options.readback = (job.desc.hold || !later_histogram) && rng_.uniform() < 0.5;
  options.llr_registers = !later_llr;
  return options;
}

uint32_t Stream::wait_head() {
  for (int poll = 0; poll < 500000; ++poll) {
    if (env_.status() & RYG_STATUS_COMP_VALID) return sb_.read(RYG_COMP_LO);
    bench_.run(8);
  }
  throw TestAbort(format("no completion for job %04x", pending_.front().desc.job_id));
}

void Stream::finish_one() {
  if (pending_.empty()) return;
  const PendingJob& job = pending_.front();

  // Both sets held would keep a histogram job waiting forever
  if (job.histogram && sb_.model().set_state(0) == ryg::SET_HELD &&
      sb_.model().set_state(1) == ryg::SET_HELD) {
    const int set = static_cast<int>(rng_.range(0, 1));
    std::printf("release set %d for job %04x\n", set, job.desc.job_id);
    sb_.release_set(set);
    ++releases_;
  }
  const JobReport report = sb_.finish(options_for(0));
  ++statuses_[RYG_COMP_STATUS(report.comp_lo) & 7];
  ++completions_since_clear_;
  note_finished(report);
  pending_.pop_front();
}

void Stream::finish_all() {
  while (!pending_.empty()) finish_one();
}

// ----------------------------------------------------------------------------
// Random actions between pushes
// ----------------------------------------------------------------------------
void Stream::maybe_release() {
  // Only where the model sees the set the next histogram job takes exactly as
  // the block does: both sets held, or no histogram job pending
  const bool both = sb_.model().set_state(0) == ryg::SET_HELD &&
                    sb_.model().set_state(1) == ryg::SET_HELD;
  bool histogram = false;
  for (const PendingJob& job : pending_) histogram = histogram || job.histogram;
  for (int set = 0; set < 2; ++set) {
    if (sb_.model().set_state(set) != ryg::SET_HELD || (histogram && !both)) continue;
    std::printf("release set %d\n", set);
    sb_.release_set(set);
    ++releases_;
    return;
  }
}

// Runs a random time into the traffic of the pending jobs
void Stream::run_into_job() {
  const uint64_t span = pending_.empty() ? 1000 : pending_.back().estimate;
  switch (rng_.range(0, 3)) {
    case 0: {
      // In a page transfer
      const int beats = static_cast<int>(rng_.range(0, 2000));
      bench_.run_until([&]() {
        return bench_.phy.in_dout() && bench_.phy.burst_beats_sent() >= beats;
      }, span + 10000);
      break;
    }
    case 1:
      // With a write burst on its way
      bench_.run_until([&]() { return bench_.mem.w_beats_open() > 0; }, span + 10000);
      break;
    default:
      bench_.run(static_cast<uint64_t>(rng_.range(0, static_cast<int64_t>(span))));
      break;
  }
}

void Stream::random_actions() {
  if (rng_.chance(0.3)) bench_.run(static_cast<uint64_t>(rng_.range(0, 5000)));
  if (rng_.chance(0.3)) readback_.sample(rng_);
  if (rng_.chance(0.3)) maybe_release();
  if (rng_.chance(0.3)) {
    const size_t keep = static_cast<size_t>(rng_.range(0, 4));
    while (pending_.size() > keep) finish_one();
  }
  if (options_.aborts && !pending_.empty() && rng_.chance(0.25)) {
    run_into_job();
    abort_now();
  }
  if (options_.resets && !pending_.empty() && rng_.chance(0.15)) {
    run_into_job();
    reset_now();
  }
}

// ----------------------------------------------------------------------------
// Abort
// ----------------------------------------------------------------------------
void Stream::abort_now() {
  ++aborts_;
  const uint32_t before = env_.status();
  const size_t flushes_before = bench_.phy.flush_cycles.size();
  env_.expect(!bench_.apb.write(RYG_CMD, RYG_CMD_ABORT), "abort refused");
  const uint64_t written = bench_.cycle;
  readback_.abort_written(written);
  counters_.abort_written(written);

  // STATUS in the first cycle after the abort, then polled until idle
  uint64_t idle_after = 0;
  for (int poll = 0; poll < 200 && idle_after == 0; ++poll)
    if (!(env_.status() & RYG_STATUS_ENGINE_BUSY)) idle_after = bench_.cycle - written;
  worst_abort_idle_ = std::max(worst_abort_idle_, idle_after == 0 ? 9999 : idle_after);
  std::printf("abort in cycle %llu, STATUS before %08x, engine idle after %llu cycles\n",
              static_cast<unsigned long long>(written), before,
              static_cast<unsigned long long>(idle_after));
  env_.expect(idle_after != 0 && idle_after <= kAbortIdleTarget,
              format("ENGINE_BUSY clear %llu cycles after the abort (0 is never)",
                     static_cast<unsigned long long>(idle_after)));

  // AXI settles, and nothing more reaches the PHY
  bool quiet = false;
  for (int poll = 0; poll < 100000 && !quiet; ++poll) {
    quiet = !(env_.status() & RYG_STATUS_AXI_BUSY);
    if (!quiet) bench_.run(8);
  }
  env_.expect(quiet, "AXI_BUSY never cleared after the abort");
  env_.expect(bench_.mem.writes_outstanding() == 0 && bench_.mem.reads_outstanding() == 0,
              format("AXI_BUSY clear with %d writes and %d reads outstanding",
                     bench_.mem.writes_outstanding(), bench_.mem.reads_outstanding()));
  const size_t entries = bench_.phy.entries.size();
  bench_.run(100);
  env_.expect(bench_.phy.entries.size() == entries, "PHY entries after the abort");
  size_t flushes = 0;
  for (size_t k = flushes_before; k < bench_.phy.flush_cycles.size(); ++k) {
    const uint64_t cycle = bench_.phy.flush_cycles[k];
    if (cycle + 1 < written) continue;
    ++flushes;
    env_.expect(cycle <= written + kFlushAfterEvent,
                format("flush %llu cycles after the abort write",
                       static_cast<unsigned long long>(cycle + 1 - written)));
  }
  env_.expect(flushes <= 1, format("%zu flush cycles after one abort", flushes));

  // Completions: kept statuses first, then at most one ABORTED, then FLUSHED
  const uint32_t posted_before = RYG_STATUS_COMP_COUNT(before);
  uint32_t kept = 0;
  int phase = 0;
  bool aborted_seen = false;
  while (!pending_.empty()) {
    const PendingJob job = pending_.front();
    const uint32_t lo = wait_head();
    const uint32_t code = RYG_COMP_STATUS(lo);
    JobOptions options;
    if (code == RYG_STATUS_FLUSHED) {
      phase = 2;
      options.ending = Ending::kFlushed;
    } else if (code == RYG_STATUS_ABORTED) {
      env_.expect(phase == 0, format("job %04x ABORTED after another ABORTED or FLUSHED job",
                                     job.desc.job_id));
      phase = 1;
      aborted_seen = true;
      options.ending = Ending::kAborted;
      options.readback = false;
      // Every job behind it is flushed, so a finished LLR pass of this job
      // is still the latest one
      options.llr_registers = true;
      options.set_acquired = RYG_COMP_SET_USED(lo) ? 1 : 0;
      options.started = false;
      for (size_t k = sb_.entry_cursor(); k < bench_.phy.entries.size(); ++k)
        options.started = options.started || (bench_.phy.entries[k].kind == RYG_PHY_TIMING &&
                                               bench_.phy.entries[k].arg == kStartMarker);
    } else {
      env_.expect(phase == 0, format("job %04x kept status %u behind an aborted or flushed job",
                                     job.desc.job_id, code));
      ++kept;
      options = options_for(0);
      options.readback = false;
    }
    const JobReport report = sb_.finish(options);
    note_finished(report);
    ++statuses_[code & 7];
    ++completions_since_clear_;
    pending_.pop_front();
    if (code == RYG_STATUS_ABORTED) check_aborted_record(report);

    // A histogram job that reached a DOUT had taken its set
    if (code == RYG_STATUS_ABORTED && job.histogram && report.first_entry >= 0) {
      bool dout = false;
      for (const PhyBurst& burst : bench_.phy.bursts)
        dout = dout || (burst.entry >= report.first_entry && burst.entry < report.end_entry);
      env_.expect(!dout || RYG_COMP_SET_USED(report.comp_lo),
                  format("job %04x reached a DOUT and reports no set", job.desc.job_id));
    }
  }

  // Jobs posted before the abort keep their status; one more may complete
  // between the STATUS read and the abort write
  env_.expect(kept >= posted_before && kept <= posted_before + 2,
              format("%u completions kept their status, %u were posted before the abort", kept,
                     posted_before));
  if (aborted_seen)
    env_.expect(flushes == 1, format("%zu flush cycles after aborting a running job", flushes));

  // Pending restore, judged only when no entry transferred between the abort
  // and its flush, because such an entry is not counted as accepted
  track_restore(written - 1);
  const bool at_abort = restore_pending_;
  track_restore(bench_.cycle);
  const bool pending = (env_.status() & RYG_STATUS_RESTORE_PEND) != 0;
  std::printf("restore %s after the abort%s\n", pending ? "pending" : "not pending",
              at_abort == restore_pending_ ? "" : ", not judged: an entry transferred after it");
  if (at_abort == restore_pending_)
    env_.expect(pending == restore_pending_,
                format("RESTORE_PEND is %d after the abort, the accepted entries leave it %d",
                       pending, restore_pending_));
  restore_pending_ = pending;
  if (pending && rng_.chance(0.5)) {
    sb_.command(RYG_CMD_DISCARD_RESTORE);
    restore_pending_ = false;
  }
}

// A job record burst that had started when the abort came completes, and then
// holds the status known when it was formed. The record is allowed, and its
// identity, status and counts are checked.
void Stream::check_aborted_record(const JobReport& report) {
  const ryg::Descriptor& desc = report.desc;
  const ryg::Expected& expected = report.expected;
  const uint64_t base = desc.result_base + RYG_MEM_JOB_RECORD;
  sb_.allow_writes(base, base + 8ull * RYG_MEM_JOB_RECORD_BEATS - 1);
  if (bench_.mem.write_cycle(base) == 0) return;

  // The record is formed after the LLR pass, so that pass had finished
  const ryg::LlrResult& llr = expected.llr;
  if (desc.llr)
    sb_.check_equal(format("job %04x aborted with its job record written, valley_valid",
                           desc.job_id),
                    RYG_COMP_VALLEY_VALID(report.comp_hi), 1);

  const uint64_t mask0 = 0xFFFFull | (0xFull << 16) | (0x1Full << 20) | (1ull << 25) |
                         (0xFFFFull << 32);
  const uint64_t want0 = (desc.job_id & 0xFFFFu) | (static_cast<uint64_t>(RYG_STATUS_OK) << 16) |
                         (static_cast<uint64_t>(expected.set_index & 1) << 20) |
                         (static_cast<uint64_t>(expected.set_used) << 21) |
                         (static_cast<uint64_t>(expected.held) << 22) |
                         (static_cast<uint64_t>(expected.saturated) << 23) |
                         (static_cast<uint64_t>(llr.valid) << 24) |
                         (static_cast<uint64_t>(expected.bisect_found) << 25) |
                         (static_cast<uint64_t>(expected.pages_done & 0xFFFFu) << 32);
  const uint64_t want1 = expected.reads_done |
                         (static_cast<uint64_t>(expected.bisect_level & 0xFF) << 32);
  std::printf("job %04x: job record written by a burst that had started before the abort\n",
              desc.job_id);
  sb_.check_equal(format("job %04x aborted, job record beat 0", desc.job_id),
                  bench_.mem.read(base) & mask0, want0);
  sb_.check_equal(format("job %04x aborted, job record beat 1", desc.job_id),
                  bench_.mem.read(base + 8) & 0xFFFFFFFFFFull, want1);

  // LLR beats, zero when the pass did not run. The record may span two
  // bursts, and the second is issued only if the abort came later.
  uint64_t want[RYG_MEM_JOB_RECORD_BEATS] = {};
  if (llr.valid) {
    want[2] = static_cast<uint8_t>(llr.valley);
    for (int k = 0; k < ryg::kSoftLevels; ++k)
      want[2] |= static_cast<uint64_t>(static_cast<uint8_t>(llr.soft[k])) << (8 * k + 8);
    want[5] = llr.zero_a | (static_cast<uint64_t>(llr.zero_b) << 8);
    for (int region = 0; region < ryg::kRegions; ++region) {
      want[6 + region] = llr.sum_a[region] & ((1ull << 40) - 1);
      want[14 + region] = llr.sum_b[region] & ((1ull << 40) - 1);
    }
  }
  for (unsigned beat = 2; beat < RYG_MEM_JOB_RECORD_BEATS; ++beat) {
    const uint64_t address = base + 8ull * beat;
    if (bench_.mem.write_cycle(address) == 0) continue;
    const uint64_t seen = bench_.mem.read(address);
    if (beat != 3 && beat != 4) {
      sb_.check_equal(format("job %04x aborted, job record beat %u", desc.job_id, beat), seen,
                      want[beat]);
      continue;
    }
    for (int field = 0; field < 4; ++field) {
      const int region = 4 * static_cast<int>(beat - 3) + field;
      const int16_t value = static_cast<int16_t>(seen >> (16 * field));
      const bool right = llr.valid ? llr.close(region, value) : value == 0;
      if (!right)
        sb_.fail(format("job %04x aborted, job record LLR %d is %d/256, expected %d/256",
                        desc.job_id, region, value, llr.valid ? llr.value[region] : 0));
    }
  }
}

// ----------------------------------------------------------------------------
// rst_n alone, in mid-traffic
// ----------------------------------------------------------------------------
void Stream::reset_now() {
  ++resets_;
  sb_.check_equal("CNT_STALL before the reset", sb_.read(RYG_CNT_STALL), 0);
  for (const PendingJob& job : pending_)
    sb_.allow_writes(job.desc.result_base, job.desc.result_base + kResultArea - 1);
  std::printf("reset in cycle %llu with %zu jobs pending, DOUT %s, %d writes outstanding\n",
              static_cast<unsigned long long>(bench_.cycle), pending_.size(),
              bench_.phy.in_dout() ? "running" : "idle", bench_.mem.writes_outstanding());
  pending_.clear();

  bench_.set_reset(true);
  bench_.run(static_cast<uint64_t>(rng_.range(1, 8)));
  bench_.set_reset(false);
  bench_.run(2);

  // Access in the first cycle after the reset ends
  bool error = true;
  const uint32_t id = bench_.apb.read(RYG_ID, &error);
  env_.expect(id == RYG_ID_VALUE && !error && bench_.apb.last_wait_states == 0,
              format("first access after reset: %08x, error %d, %llu wait states", id, error,
                     static_cast<unsigned long long>(bench_.apb.last_wait_states)));
  sb_.note_block_reset();
  restore_pending_ = false;
  restore_cursor_ = bench_.phy.entries.size();
  readback_.block_reset();
  counters_.block_reset();
  completions_since_clear_ = 0;
  irq_stray_base_ = bench_.phy.stray_beats_sent;

  // Reset values
  sb_.check_equal("STATUS after reset", env_.status(), 0);
  sb_.check_equal("IRQ_STATUS after reset", sb_.read(RYG_IRQ_STATUS), 0);
  sb_.check_equal("IRQ_MASK after reset", sb_.read(RYG_IRQ_MASK), 0);
  sb_.check_equal("WATCHDOG after reset", sb_.read(RYG_WATCHDOG), 0);
  const uint32_t counters[] = {RYG_CNT_PAGES, RYG_CNT_READS, RYG_CNT_STRAY, RYG_CNT_DOUT_HOLD,
                               RYG_CNT_STALL};
  for (uint32_t address : counters)
    sb_.check_equal(format("counter %04x after reset", address), sb_.read(address), 0);
  sb_.check_equal("LLR_VALLEY after reset", sb_.read(RYG_LLR_VALLEY), 0);
  sb_.check_equal("DESC0 after reset", sb_.read(RYG_DESC(0)), 0);
  const unsigned entry = static_cast<unsigned>(rng_.range(0, RYG_TEMPLATE_ENTRIES - 1));
  sb_.check_equal("template entry after reset", sb_.read(RYG_TEMPLATE(entry)), 0);
  sb_.check_equal("level entry after reset",
                  sb_.read(RYG_LEVEL_W0(static_cast<unsigned>(rng_.range(0, 25)))), 0);
  env_.expect(!bench_.irq, "irq high after reset");

  env_.configure(vendor_, env_.mode, rotate_);
  sb_.write(RYG_IRQ_MASK, irq_mask_);
}

// ----------------------------------------------------------------------------
// Pending restore from the PHY entry log
// ----------------------------------------------------------------------------
void Stream::track_restore(uint64_t until_cycle) {
  // The first entry of a level change sets it and the job-end marker, the last
  // entry of a restore, clears it
  const auto& entries = bench_.phy.entries;
  for (; restore_cursor_ < entries.size() && entries[restore_cursor_].cycle <= until_cycle;
       ++restore_cursor_) {
    const PhyEntry& entry = entries[restore_cursor_];
    if (entry.kind == RYG_PHY_CMD && entry.arg == env_.profile.feature_cmd) restore_pending_ = true;
    if (entry.kind == RYG_PHY_TIMING && entry.arg == kEndMarker) restore_pending_ = false;
  }
}

// ----------------------------------------------------------------------------
// Stream
// ----------------------------------------------------------------------------
void Stream::run() {
  bench_.strict_reset_exit = true;
  sb_.gap_excludes_phy_refusals = true;
  env_.start();
  restore_cursor_ = bench_.phy.entries.size();
  jobs_total_ = static_cast<int>(rng_.range(20, 40));
  std::printf("stream of %d jobs, aborts %s, resets %s\n", jobs_total_,
              options_.aborts ? "on" : "off", options_.resets ? "on" : "off");

  while (jobs_pushed_ < jobs_total_) {
    new_segment();
    if (rng_.chance(0.15)) {
      flood();
      continue;
    }
    const int count = static_cast<int>(rng_.range(2, 6));
    for (int k = 0; k < count && jobs_pushed_ < jobs_total_; ++k) {
      bool limit_case = false;
      ryg::Descriptor desc = draw_job(limit_case);
      fit_budget(desc, limit_case);
      desc.target = static_cast<uint32_t>(
          pick_target(ryg::level_table_index(desc.mode, desc.level)));
      make_room();
      push(desc);
      random_actions();
    }
  }
  finish_all();
  check_quiet();
  counters_.check();
  check_interrupts();

  // Figures of the stream
  std::printf("stream: %d jobs, %d OK, %d invalid, %d aborted, %d flushed, %d aborts, %d resets, "
              "%d floods, %d releases\n",
              jobs_pushed_, statuses_[RYG_STATUS_OK], statuses_[RYG_STATUS_INVALID_DESCRIPTOR],
              statuses_[RYG_STATUS_ABORTED], statuses_[RYG_STATUS_FLUSHED], aborts_, resets_,
              floods_, releases_);
  readback_.print_figures();
  std::string reached;
  for (const auto& entry : tally_) reached += format(" %s %d", entry.first.c_str(), entry.second);
  std::printf("stream reached:%s\n", reached.c_str());
  if (aborts_)
    std::printf("figure abort_to_idle %llu cycles worst of %d aborts (target %llu)\n",
                static_cast<unsigned long long>(worst_abort_idle_), aborts_,
                static_cast<unsigned long long>(kAbortIdleTarget));
}

TestRegistration random_stream("random_stream", [](TestEnv& env) {
  Stream stream(env, StreamOptions());
  stream.run();
});

TestRegistration random_stream_abort("random_stream_abort", [](TestEnv& env) {
  StreamOptions options;
  options.aborts = true;
  Stream stream(env, options);
  stream.run();
});

TestRegistration random_stream_reset("random_stream_reset", [](TestEnv& env) {
  StreamOptions options;
  options.aborts = true;
  options.resets = true;
  Stream stream(env, options);
  stream.run();
});

// ----------------------------------------------------------------------------
// Abort while only the result writes of the running job are left
// ----------------------------------------------------------------------------
TestRegistration abort_result_writes_flush("abort_result_writes_flush", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  // One read, then a window dump that drains slowly
  ryg::Descriptor desc = env.descriptor();
  desc.start = 0;
  desc.levels = 1;
  desc.page_beats = 2560;
  desc.window = true;
  desc.read_records = true;
  desc.hist_dump = true;
  ryg::Descriptor queued = env.descriptor();
  queued.levels = 2;
  queued.page_beats = 64;
  env.bench.mem.w_ready_probability = 0.1;
  env.bench.mem.b_latency_min = 20;
  env.bench.mem.b_latency_max = 60;
  const size_t bursts_before = env.bench.phy.bursts.size();
  env.sb.push(desc);
  env.sb.push(queued);

  bool reached = false;
  for (int poll = 0; poll < 100000 && !reached; ++poll) {
    const uint32_t state = env.status();
    reached = (state & RYG_STATUS_JOB_ACTIVE) && !(state & RYG_STATUS_ENGINE_BUSY) &&
              env.bench.phy.bursts.size() > bursts_before && !env.bench.phy.busy();
  }
  env.expect(reached, "the sweep never ended ahead of its result writes");
  const uint32_t before = env.status();

  // One flush cycle within 8 cycles of the abort
  const size_t flushes_before = env.bench.phy.flush_cycles.size();
  env.expect(!env.bench.apb.write(RYG_CMD, RYG_CMD_ABORT), "abort refused");
  const uint64_t written = env.bench.cycle;
  env.bench.run(2 * kFlushAfterEvent);
  size_t flushes = 0;
  for (size_t k = flushes_before; k < env.bench.phy.flush_cycles.size(); ++k)
    flushes += env.bench.phy.flush_cycles[k] + 1 >= written &&
               env.bench.phy.flush_cycles[k] <= written + kFlushAfterEvent;
  std::printf("abort with STATUS %08x: %zu flush cycles within %llu cycles\n", before, flushes,
              static_cast<unsigned long long>(kFlushAfterEvent));
  env.expect(flushes == 1, format("%zu flush cycles after aborting a running job, expected 1",
                                  flushes));

  JobOptions aborted;
  aborted.ending = Ending::kAborted;
  aborted.readback = false;
  aborted.llr_registers = false;
  aborted.set_acquired = 1;
  const JobReport stopped = env.sb.finish(aborted);
  env.sb.check_equal("status of the running job", RYG_COMP_STATUS(stopped.comp_lo),
                     RYG_STATUS_ABORTED);
  JobOptions flushed;
  flushed.ending = Ending::kFlushed;
  const JobReport dropped = env.sb.finish(flushed);
  env.sb.check_equal("status of the queued job", RYG_COMP_STATUS(dropped.comp_lo),
                     RYG_STATUS_FLUSHED);
});

}  // namespace
}  // namespace tb
