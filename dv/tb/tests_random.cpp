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

// Error draws
constexpr int kRestoreEntries = 8;           // level change of six entries, job end of two
constexpr int kStartEntries = 2;             // job start template, marker last
constexpr int kFirstDoutEntry = 17;          // start, level change and page read up to the DOUT
constexpr uint64_t kFlushLookBack = 16;
constexpr uint64_t kFlushLookAhead = 24;
constexpr uint64_t kAbortNear = 64;
constexpr uint64_t kWriteErrorKnown = 8;     // cycles a write response needs to reach the status
constexpr uint64_t kHaltedQuiet = 300;
constexpr uint64_t kFlushCompleteBefore = 13;  // a read ending this early before a flush counts
constexpr uint64_t kFlushDropWithin = 4;       // and one ending this close to it never does
constexpr uint64_t kSetWaitLimit = 200000;
constexpr uint64_t kReleaseNear = 8;           // a release this close to a stop may go either way

const char* const kVendors[] = {"vendor_a", "vendor_b", "vendor_c"};

struct StreamOptions {
  bool aborts = false;
  bool resets = false;
  double error_rate = 0.0;   // chance that a valid job draws an error
  int jobs_min = 20;
  int jobs_max = 40;
};

// ----------------------------------------------------------------------------
// Errors drawn into the stream
// ----------------------------------------------------------------------------
enum class Fault {
  kStall,
  kRefuse,
  kRestoreEnd,
  kRestoreStart,
  kLengthEarly,
  kLengthLate,
  kRefuseStart
};

const char* fault_name(Fault fault) {
  switch (fault) {
    case Fault::kStall: return "phy_stall_in_burst";
    case Fault::kRefuse: return "phy_entry_refused";
    case Fault::kRestoreEnd: return "phy_restore_end";
    case Fault::kRestoreStart: return "phy_restore_start";
    case Fault::kLengthEarly: return "phy_length_early";
    case Fault::kRefuseStart: return "phy_refused_before_dout";
    default: return "phy_length_late";
  }
}

bool refuses(Fault fault) {
  return fault == Fault::kRefuse || fault == Fault::kRestoreEnd || fault == Fault::kRestoreStart ||
         fault == Fault::kRefuseStart;
}

// One armed PHY fault, and what it did once it fired
struct PhyPlan {
  Fault fault = Fault::kStall;
  int burst = -1;
  uint64_t armed_cycle = 0;
  bool closed = false;
  bool fired = false;
  bool landed = false;
  uint64_t start_cycle = 0;
  size_t start_entry = 0;
  std::vector<uint64_t> refused;
};

enum ResultPart { kPartRecord, kPartDump, kPartRecords, kPartWindow };
const char* const kPartNames[] = {"job_record", "hist_dump", "page_records", "window_dump"};

struct ErrorDraw {
  bool restore_start = false;
  int write_part = -1;
  bool write_decode = false;
  bool read_error = false;
  bool read_decode = false;
};

struct PendingJob {
  ryg::Descriptor desc;
  bool valid = false;
  bool histogram = false;
  int level_index = -1;
  uint64_t estimate = 0;
  ErrorDraw draw;
  uint64_t set_freed = 0;   // release that ended a wait with both sets HELD
};

// What ended a job, worked out from the PHY and AXI logs
struct Outcome {
  int status = 0;             // PHY_TIMEOUT, PHY_LENGTH or AXI_READ_ERROR, 0 for none
  uint64_t event = 0;         // cycle of the stopping error
  std::string kind;
  bool refusal = false;
  bool restore_start = false;
  bool started = true;
  uint64_t write_error = 0;   // first failing write response
  uint64_t last_beat = 0;     // of the job's last whole burst
  long first_entry = -1;      // entries of the job
  long end_entry = -1;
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
        irq_rng_(mix_seed(env.seed, 0x697271)),
        error_rng_(mix_seed(env.seed, 0x657272)),
        readback_rng_(mix_seed(env.seed, 0x726462)) {}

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
  void push(const ryg::Descriptor& desc, const ErrorDraw& draw = ErrorDraw());
  JobOptions options_for(size_t position) const;
  void finish_one();
  void finish_all();
  uint32_t wait_head();

  // Random actions
  void random_actions();
  void maybe_release();
  void run_into_job();
  void abort_now(bool halted = false);
  void check_aborted_record(const JobReport& report, const std::vector<int>& statuses,
                            bool llr_expected);
  void reset_now();

  // Pending restore as the accepted PHY entries leave it
  void track_restore(uint64_t until_cycle);

  // Counters against the completed reads and pages
  void clear_counters();

  // Every completion the stream takes
  void note_finished(const JobReport& report);

  // Interrupt causes of a quiet block and the irq pin
  void check_interrupts();

  // Errors
  bool errors() const { return options_.error_rate > 0.0; }
  void set_watchdog();
  ErrorDraw draw_error(ryg::Descriptor& desc);
  bool arm_phy(Fault fault, const ryg::Descriptor& desc);
  void draw_write_error(const ryg::Descriptor& desc, ErrorDraw& draw, bool record = true);
  void draw_read_error(const ryg::Descriptor& desc, ErrorDraw& draw, int page = -1);
  bool arm_restore_start(const ryg::Descriptor& desc, ErrorDraw& draw);
  bool draw_set_wait_stop(ryg::Descriptor& desc, ErrorDraw& draw);
  uint64_t reads_ahead(const ryg::Descriptor& desc) const;
  bool both_held() const;
  void release_for_waiting(int set);
  bool ended_while_waiting();
  int set_taken(const PendingJob& job, const Outcome& outcome);
  void settle_plans();
  bool phy_fault_open();
  uint64_t expiry(const PhyPlan& plan) const;
  Outcome analyze(const PendingJob& job);
  uint64_t read_cut(const PendingJob& job, const Outcome& outcome);
  void job_entries(const PendingJob& job, long& start, size_t& end) const;
  uint32_t pages_complete(const PendingJob& job, const std::vector<const PhyBurst*>& bursts) const;
  uint64_t abort_cut(const PendingJob& job, uint64_t written);
  void apply(const PendingJob& job, const Outcome& outcome, JobOptions& options);
  void after_completion(const PendingJob& job, const Outcome& outcome, const JobReport& report,
                        bool in_abort);
  void check_restore_ahead(const JobReport& report);
  bool abort_near(uint64_t cycle) const;
  void print_error_tally() const;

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
  bool restore_unknown_ = false;   // entries moved it between a stop and its flush
  int restore_target_ = -1;
  int restore_index_ = -1;
  bool restore_addr_next_ = false;
  size_t restore_change_entry_ = 0;   // feature command that set it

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
  bool halts_since_clear_ = false;

  // Error draws and their outcomes
  Rng error_rng_;
  Rng readback_rng_;
  uint32_t watchdog_ = 0;
  std::vector<PhyPlan> plans_;
  std::vector<uint64_t> abort_cycles_;
  struct RestoreCheck {
    bool active = false;
    bool pending = false;
    int target = -1;
    int index = -1;
    uint64_t since = 0;
  } restore_check_;
  std::map<std::string, int> errors_;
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
  if (!restore_unknown_)
    env_.expect(((state & RYG_STATUS_RESTORE_PEND) != 0) == restore_pending_,
                format("RESTORE_PEND is %d, the accepted entries leave it %d",
                       (state & RYG_STATUS_RESTORE_PEND) != 0, restore_pending_));
  restore_pending_ = (state & RYG_STATUS_RESTORE_PEND) != 0;
  restore_unknown_ = false;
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
  // Interrupt causes and counters are cleared together, so the stray beats
  // since the last counter clear decide STRAY
  const bool stray = counters_.stray_beats() != 0;
  const uint32_t want = (completions_since_clear_ ? RYG_IRQ_COMPLETION : 0u) |
                        (stray ? RYG_IRQ_STRAY : 0u) | (halts_since_clear_ ? RYG_IRQ_HALTED : 0u);
  sb_.check_equal("IRQ_STATUS of a quiet block", causes & 0x1Fu, want);
  env_.expect(bench_.irq == ((causes & irq_mask_) != 0),
              format("irq is %d with IRQ_STATUS %02x and IRQ_MASK %02x", bench_.irq, causes,
                     irq_mask_));

  // Clear every cause, then a new mask
  sb_.write(RYG_IRQ_STATUS, 0x1F);
  sb_.check_equal("IRQ_STATUS after the clear", sb_.read(RYG_IRQ_STATUS), 0);
  env_.expect(!bench_.irq, "irq high with IRQ_STATUS clear");
  completions_since_clear_ = 0;
  halts_since_clear_ = false;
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
    restore_check_.active = false;
    env_.expect(!(env_.status() & RYG_STATUS_RESTORE_PEND), "DISCARD_RESTORE left it pending");
  }
  bench_.mem.clear_error_ranges();

  vendor_ = kVendors[rng_.range(0, 2)];
  const int mode = static_cast<int>(rng_.range(0, 3));
  rotate_ = rng_.chance(0.3) ? static_cast<int>(rng_.range(1, 127)) : 0;
  env_.configure(vendor_, mode, rotate_);
  std::printf("segment: %s mode %d templates rotated by %d\n", vendor_.c_str(), mode, rotate_);
  shape_traffic();
  clear_counters();
  if (errors()) {
    watchdog_ = static_cast<uint32_t>(error_rng_.range(300, 1000));
    set_watchdog();
  }
}

void Stream::set_watchdog() {
  sb_.write(RYG_WATCHDOG, watchdog_);
  std::printf("watchdog %u cycles\n", watchdog_);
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
    desc.hold = rng_.chance(errors() ? 0.35 : 0.2);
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

void Stream::push(const ryg::Descriptor& desc, const ErrorDraw& draw) {
  PendingJob job;
  job.desc = desc;
  job.draw = draw;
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

  // Both sets held would keep a histogram job waiting forever. In the error
  // streams the job first gets the time to fail while it waits.
  if (job.histogram && both_held()) {
    if (errors()) ++errors_["histogram_job_behind_both_held"];
    const bool ended = errors() && ended_while_waiting();
    const int set = static_cast<int>(rng_.range(0, 1));
    if (!ended) {
      std::printf("release set %d for job %04x\n", set, job.desc.job_id);
      release_for_waiting(set);
      ++releases_;
    }
  }
  if (!errors()) {
    const JobReport report = sb_.finish(options_for(0));
    ++statuses_[RYG_COMP_STATUS(report.comp_lo) & 7];
    ++completions_since_clear_;
    note_finished(report);
    pending_.pop_front();
    return;
  }

  // The ending follows from the errors that reached the job by the time it completed
  const PendingJob current = job;
  JobOptions options = options_for(0);
  Outcome outcome;
  if (current.valid) {
    wait_head();
    outcome = analyze(current);
    apply(current, outcome, options);
  }
  const JobReport report = sb_.finish(options);
  ++statuses_[RYG_COMP_STATUS(report.comp_lo) & 7];
  ++completions_since_clear_;
  note_finished(report);
  pending_.pop_front();
  if (current.valid) after_completion(current, outcome, report, false);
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
  const bool both = both_held();
  bool histogram = false;
  for (const PendingJob& job : pending_) histogram = histogram || job.histogram;
  for (int set = 0; set < 2; ++set) {
    if (sb_.model().set_state(set) != ryg::SET_HELD || (histogram && !both)) continue;
    std::printf("release set %d\n", set);
    release_for_waiting(set);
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

  // Bins read just ahead of the abort or reset, from a generator of their own
  // so that the stream's draws stay as they were
  if (readback_rng_.chance(0.5)) readback_.sample(readback_rng_);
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
void Stream::abort_now(bool halted) {
  ++aborts_;
  const uint32_t before = env_.status();
  const size_t flushes_before = bench_.phy.flush_cycles.size();
  env_.expect(!bench_.apb.write(RYG_CMD, RYG_CMD_ABORT), "abort refused");
  const uint64_t written = bench_.cycle;
  readback_.abort_written(written);
  counters_.abort_written(written);
  abort_cycles_.push_back(written);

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
  if (halted)
    env_.expect(flushes == 1, format("%zu flush cycles after an abort of queued jobs behind a "
                                     "halt",
                                     flushes));

  // Completions: kept statuses first, then at most one ABORTED, then FLUSHED
  const uint32_t posted_before = RYG_STATUS_COMP_COUNT(before);
  uint32_t kept = 0;
  int phase = 0;
  bool aborted_seen = false;
  bool halt_required = halted;
  while (!pending_.empty()) {
    const PendingJob job = pending_.front();
    const uint32_t lo = wait_head();
    const uint32_t code = RYG_COMP_STATUS(lo);
    Outcome outcome;
    if (errors() && job.valid && code != RYG_STATUS_FLUSHED) outcome = analyze(job);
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
      if (outcome.status && outcome.event < written) options.stop_cycle = read_cut(job, outcome);
      else if (job.valid) options.stop_cycle = abort_cut(job, written);
    } else {
      env_.expect(phase == 0, format("job %04x kept status %u behind an aborted or flushed job",
                                     job.desc.job_id, code));
      ++kept;
      options = options_for(0);
      options.readback = false;
      if (errors() && job.valid) apply(job, outcome, options);
    }
    const JobReport report = sb_.finish(options);
    note_finished(report);
    ++statuses_[code & 7];
    ++completions_since_clear_;
    pending_.pop_front();
    if (code == RYG_STATUS_ABORTED) {
      // The record holds the status known when it was formed
      std::vector<int> statuses = {RYG_STATUS_OK};
      const bool stopped = outcome.status && outcome.event < written;
      if (stopped) statuses = {outcome.status};
      else if (outcome.write_error && outcome.write_error < written)
        statuses.push_back(RYG_STATUS_AXI_WRITE_ERROR);
      check_aborted_record(report, statuses, !stopped);
      if (errors() && job.valid && (outcome.status || outcome.write_error)) {
        ++errors_[(outcome.status ? outcome.kind : std::string("axi_write")) + "_then_aborted"];

        // A restore that timed out before the abort had halted the queue
        const bool in_restore = outcome.refusal && (outcome.restore_start ||
                                                    report.expected.pages_done == job.desc.pages);
        if (in_restore && outcome.event + 2 < written) {
          halt_required = true;
          halts_since_clear_ = true;
        }
      }
    } else if (code != RYG_STATUS_FLUSHED && errors() && job.valid) {
      after_completion(job, outcome, report, true);
    }

    if (errors() && code == RYG_STATUS_ABORTED && job.histogram &&
        !RYG_COMP_SET_USED(report.comp_lo))
      ++errors_["aborted_with_no_set"];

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
  const bool judged = at_abort == restore_pending_ && !restore_unknown_;
  std::printf("restore %s after the abort%s\n", pending ? "pending" : "not pending",
              judged ? "" : ", not judged: an entry transferred after it");
  if (judged)
    env_.expect(pending == restore_pending_,
                format("RESTORE_PEND is %d after the abort, the accepted entries leave it %d",
                       pending, restore_pending_));
  restore_pending_ = pending;
  restore_unknown_ = false;
  restore_check_.active = false;

  // A halted queue stays halted through an abort
  if (errors()) {
    const uint32_t state = env_.status();
    env_.expect(!halt_required || (state & RYG_STATUS_HALTED),
                format("STATUS %08x after an abort behind a restore timeout", state));
    if (state & RYG_STATUS_HALTED) {
      env_.expect(halts_since_clear_, format("STATUS %08x halted after an abort with no restore "
                                             "timeout", state));
      halts_since_clear_ = true;
      sb_.command(RYG_CMD_RESUME);
      std::printf("resume after the abort\n");
    }
  }
  if (pending && rng_.chance(0.5)) {
    sb_.command(RYG_CMD_DISCARD_RESTORE);
    restore_pending_ = false;
  }
  counters_.check();
}

// A job record burst that had started when the abort came completes, and then
// holds the status known when it was formed. The record is allowed, and its
// identity, status and counts are checked.
void Stream::check_aborted_record(const JobReport& report, const std::vector<int>& statuses,
                                  bool llr_expected) {
  const ryg::Descriptor& desc = report.desc;
  const ryg::Expected& expected = report.expected;
  const uint64_t base = desc.result_base + RYG_MEM_JOB_RECORD;
  sb_.allow_writes(base, base + 8ull * RYG_MEM_JOB_RECORD_BEATS - 1);
  if (bench_.mem.write_cycle(base) == 0) return;

  // The record is formed after the LLR pass, so that pass had finished
  const ryg::LlrResult& llr = expected.llr;
  if (desc.llr && llr_expected)
    sb_.check_equal(format("job %04x aborted with its job record written, valley_valid",
                           desc.job_id),
                    RYG_COMP_VALLEY_VALID(report.comp_hi), 1);

  const uint64_t record0 = bench_.mem.read(base);
  const int status = static_cast<int>((record0 >> 16) & 0xF);
  if (std::find(statuses.begin(), statuses.end(), status) == statuses.end())
    sb_.fail(format("job %04x aborted, job record status %d, expected %d%s", desc.job_id, status,
                    statuses.front(), statuses.size() > 1 ? " or another known one" : ""));
  const uint64_t mask0 = 0xFFFFull | (0x1Full << 20) | (1ull << 25) | (0xFFFFull << 32);
  const uint64_t want0 = (desc.job_id & 0xFFFFu) |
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
  sb_.check_equal(format("job %04x aborted, job record beat 0", desc.job_id), record0 & mask0,
                  want0);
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
// Error draws
// ----------------------------------------------------------------------------
uint64_t Stream::reads_ahead(const ryg::Descriptor& desc) const {
  auto reads = [](const ryg::Descriptor& job) {
    const uint64_t levels =
        job.order == ryg::ORDER_BISECTING ? RYG_BISECT_LEVEL_SLOTS : job.levels;
    return static_cast<uint64_t>(job.pages) * levels * job.repeat;
  };
  uint64_t total = reads(desc);
  for (const PendingJob& job : pending_)
    if (job.valid) total += reads(job.desc);
  return total;
}

bool Stream::both_held() const {
  return sb_.model().set_state(0) == ryg::SET_HELD && sb_.model().set_state(1) == ryg::SET_HELD;
}

// A release with both sets HELD ends the wait of the first histogram job
// pending. A stop of that job before the release leaves it with no set.
void Stream::release_for_waiting(int set) {
  if (both_held())
    for (PendingJob& job : pending_)
      if (job.histogram) {
        job.set_freed = bench_.cycle;
        break;
      }
  sb_.release_set(set);
}

// The job at the head runs up to its first DOUT and holds it there for a set.
// It ends in that wait only by a stop ahead of the DOUT, so once the DOUT is
// held and no map read is open, a release cannot meet a stop.
bool Stream::ended_while_waiting() {
  const uint32_t held_before = sb_.read(RYG_CNT_DOUT_HOLD);
  for (uint64_t waited = 0; waited < kSetWaitLimit; waited += 16) {
    const uint32_t state = env_.status();
    if (state & RYG_STATUS_COMP_VALID) {
      std::printf("job %04x completed while it waited for a set\n", pending_.front().desc.job_id);
      return true;
    }
    if (!(state & RYG_STATUS_AXI_BUSY) && sb_.read(RYG_CNT_DOUT_HOLD) != held_before) return false;
    bench_.run(16);
  }
  ++errors_["set_wait_limit_reached"];
  return false;
}

// Copies what a refusal did before the next one overwrites it, and closes
// plans that can no longer fire
void Stream::settle_plans() {
  if (plans_.empty() || plans_.back().closed) return;
  PhyPlan& plan = plans_.back();
  const PhyModel& phy = bench_.phy;
  if (!refuses(plan.fault)) {
    plan.closed = static_cast<int>(phy.bursts.size()) > plan.burst;
    return;
  }
  if (phy.refusing()) return;
  if (!phy.refusal_armed()) {
    plan.fired = plan.armed_cycle > 0 && phy.refusal_start_cycle >= plan.armed_cycle;
    if (plan.fired) {
      plan.start_cycle = phy.refusal_start_cycle;
      plan.start_entry = phy.refusal_start_entry;
      plan.refused = phy.refusal_cycles;
    }
    plan.closed = true;
  }
}

bool Stream::phy_fault_open() {
  settle_plans();
  return !plans_.empty() && !plans_.back().closed;
}

bool Stream::arm_phy(Fault fault, const ryg::Descriptor& desc) {
  PhyModel& phy = bench_.phy;
  PhyPlan plan;
  plan.fault = fault;
  const int ahead = static_cast<int>(
      error_rng_.range(0, static_cast<int64_t>(std::max<uint64_t>(1, reads_ahead(desc))) - 1));
  plan.burst = static_cast<int>(phy.bursts.size()) + ahead;
  const double part = error_rng_.uniform();
  int accepted = static_cast<int>(error_rng_.range(0, kRestoreEntries - 1));

  switch (fault) {
    case Fault::kStall: phy.stall_burst_part(plan.burst, part); break;
    case Fault::kLengthEarly:
      phy.inject_length_fault_part(plan.burst, LengthFault::kEarly, part);
      break;
    case Fault::kLengthLate:
      phy.inject_length_fault_part(plan.burst, LengthFault::kLate, part);
      break;
    case Fault::kRefuse: phy.refuse_entries(plan.burst, accepted); break;
    case Fault::kRestoreEnd: {
      // The job runs alone, so its last burst is known
      finish_all();
      const uint32_t state = env_.status();
      if ((state & RYG_STATUS_JOB_ACTIVE) || RYG_STATUS_DESC_COUNT(state) != 0) return false;
      plan.burst = static_cast<int>(phy.bursts.size() + desc.pages * desc.levels * desc.repeat) - 1;
      phy.refuse_entries(plan.burst, accepted);
      break;
    }
    case Fault::kRestoreStart:
      plan.burst = -1;
      phy.refuse_entries(-1, accepted);
      break;
    case Fault::kRefuseStart:
      // Past the start marker and ahead of the first DOUT
      plan.burst = -1;
      accepted = static_cast<int>(error_rng_.range(kStartEntries, kFirstDoutEntry - 1));
      phy.refuse_entries(-1, accepted);
      break;
  }
  plan.armed_cycle = bench_.cycle;
  plans_.push_back(plan);
  ++errors_[std::string("drawn_") + fault_name(fault)];
  std::printf("error drawn: %s on burst %d, %d entries in, part %.3f\n", fault_name(fault),
              plan.burst, accepted, part);
  return true;
}

void Stream::draw_write_error(const ryg::Descriptor& desc, ErrorDraw& draw, bool record) {
  const bool bisecting = desc.order == ryg::ORDER_BISECTING;
  std::vector<int> parts;
  if (record) parts.push_back(kPartRecord);
  if (!bisecting && desc.hist_dump) parts.push_back(kPartDump);
  if (desc.read_records) parts.push_back(kPartRecords);
  if (desc.window) parts.insert(parts.end(), 2, kPartWindow);
  if (parts.empty()) return;
  draw.write_part = parts[static_cast<size_t>(
      error_rng_.range(0, static_cast<int64_t>(parts.size()) - 1))];
  draw.write_decode = error_rng_.chance(0.5);

  const uint64_t base = desc.result_base;
  const uint64_t window_bytes = desc.window ? RYG_MEM_WINDOW_BYTES : 0;
  const uint64_t slots = (bisecting ? RYG_BISECT_LEVEL_SLOTS : desc.levels) * desc.repeat;
  const uint64_t block_bytes =
      window_bytes + (desc.read_records ? RYG_MEM_RECORD_BYTES * (1 + slots) : 0);
  const uint64_t page = static_cast<uint64_t>(error_rng_.range(0, desc.pages - 1));
  const uint64_t block = base + RYG_MEM_PAGE_BLOCKS + page * block_bytes;
  uint64_t address = 0;
  switch (draw.write_part) {
    case kPartRecord:
      address = base + RYG_MEM_JOB_RECORD + 8 * error_rng_.range(0, RYG_MEM_JOB_RECORD_BEATS - 1);
      break;
    case kPartDump:
      address = base + RYG_MEM_HIST_DUMP + 8 * error_rng_.range(0, RYG_MEM_HIST_DUMP_BEATS - 1);
      break;
    case kPartRecords: {
      // Bisecting pages always read their first level
      const int64_t last = bisecting ? desc.repeat : static_cast<int64_t>(slots);
      address = block + window_bytes + RYG_MEM_RECORD_BYTES * error_rng_.range(0, last) +
                8 * error_rng_.range(0, 7);
      break;
    }
    default:
      address = block + 8 * error_rng_.range(0, RYG_MEM_WINDOW_BYTES / 8 - 1);
      break;
  }
  bench_.mem.add_error_range(address, address + 7, true, false, draw.write_decode);
  ++errors_[format("drawn_axi_write_%s_%s", draw.write_decode ? "decerr" : "slverr",
                   kPartNames[draw.write_part])];
  std::printf("error drawn: write %s at %llx in the %s of job %04x\n",
              draw.write_decode ? "DECERR" : "SLVERR", static_cast<unsigned long long>(address),
              kPartNames[draw.write_part], desc.job_id);
}

void Stream::draw_read_error(const ryg::Descriptor& desc, ErrorDraw& draw, int page_drawn) {
  draw.read_error = true;
  draw.read_decode = error_rng_.chance(0.5);
  const int64_t page_index = page_drawn >= 0 ? page_drawn : error_rng_.range(0, desc.pages - 1);
  const uint64_t page = static_cast<uint64_t>(page_index);
  const uint64_t word = static_cast<uint64_t>(error_rng_.range(0, 2 * desc.page_beats - 1));
  const uint64_t address = desc.ref_base + page * desc.ref_stride + 8 * word;
  bench_.mem.add_error_range(address, address + 7, false, true, draw.read_decode);
  ++errors_[format("drawn_axi_read_%s", draw.read_decode ? "decerr" : "slverr")];
  std::printf("error drawn: read %s at %llx, page %llu of job %04x\n",
              draw.read_decode ? "DECERR" : "SLVERR", static_cast<unsigned long long>(address),
              static_cast<unsigned long long>(page), desc.job_id);
}

// A pending restore ahead of a job that runs alone. A histogram job takes a
// FREE set while the restore runs, and with both sets HELD it ends without one.
bool Stream::arm_restore_start(const ryg::Descriptor& desc, ErrorDraw& draw) {
  finish_all();
  const uint32_t state = env_.status();
  if (!(state & RYG_STATUS_RESTORE_PEND) || (state & RYG_STATUS_JOB_ACTIVE) ||
      RYG_STATUS_DESC_COUNT(state) != 0)
    return false;
  draw.restore_start = arm_phy(Fault::kRestoreStart, desc);
  return draw.restore_start;
}

// A histogram job that will find both sets HELD waits ahead of its first DOUT.
// Half of its error draws are stops that can end that wait. With the queue
// drained, it is a timeout in the pending restore, or on one of its own entries
// when none is pending. Otherwise it is an error on its first page's class map.
bool Stream::draw_set_wait_stop(ryg::Descriptor& desc, ErrorDraw& draw) {
  bool waits = both_held();
  for (const PendingJob& job : pending_) waits = waits && !job.histogram;
  if (!waits || !error_rng_.chance(0.5)) return false;

  // PHY timeouts, with the job running alone
  if (!phy_fault_open() && error_rng_.chance(0.5)) {
    finish_all();
    const uint32_t state = env_.status();
    if (!(state & RYG_STATUS_JOB_ACTIVE) && RYG_STATUS_DESC_COUNT(state) == 0 && both_held()) {
      const bool restore = (state & RYG_STATUS_RESTORE_PEND) != 0;
      if (restore) draw.restore_start = arm_phy(Fault::kRestoreStart, desc);
      const bool placed = restore ? draw.restore_start : arm_phy(Fault::kRefuseStart, desc);
      if (placed) {
        ++errors_[restore ? "drawn_set_wait_restore_start" : "drawn_set_wait_refusal"];
        return true;
      }
    }
  }

  // Class map of the first page
  ryg::Descriptor classified = desc;
  classified.classify = true;
  if (!sb_.model().descriptor_valid(classified, sb_.level_entry(classified))) return false;
  desc = classified;
  draw_read_error(desc, draw, 0);
  ++errors_["drawn_set_wait_map_error"];
  return true;
}

ErrorDraw Stream::draw_error(ryg::Descriptor& desc) {
  ErrorDraw draw;
  if (!errors() || !error_rng_.chance(options_.error_rate)) return draw;
  if (!sb_.model().descriptor_valid(desc, sb_.level_entry(desc))) return draw;
  const bool histogram = desc.order != ryg::ORDER_BISECTING;
  if (histogram && draw_set_wait_stop(desc, draw)) return draw;
  const bool phy_free = !phy_fault_open();
  bool placed = false;
  if (desc.classify && error_rng_.chance(0.3)) {
    // The job record is kept clear of a second error here, because it tells
    // which read the flush left in doubt
    draw_read_error(desc, draw);
    if (error_rng_.chance(0.15)) draw_write_error(desc, draw, false);
    return draw;
  }
  const int pick = static_cast<int>(error_rng_.range(0, 99));

  if (pick < 13 && phy_free) {
    placed = arm_phy(Fault::kStall, desc);
  } else if (pick < 26 && phy_free) {
    placed = arm_phy(Fault::kRefuse, desc);
  } else if (pick < 36 && phy_free && histogram) {
    placed = arm_phy(Fault::kRestoreEnd, desc);
  } else if (pick < 48 && phy_free && (restore_pending_ || restore_unknown_)) {
    placed = arm_restore_start(desc, draw);
  } else if (pick < 58 && phy_free) {
    placed = arm_phy(Fault::kLengthEarly, desc);
  } else if (pick < 68 && phy_free) {
    placed = arm_phy(Fault::kLengthLate, desc);
  }
  if (!placed || error_rng_.chance(0.15)) draw_write_error(desc, draw);
  return draw;
}

// ----------------------------------------------------------------------------
// Outcome of a job from the logs
// ----------------------------------------------------------------------------
// The watchdog counts the cycles with a presented entry refused after the
// latest accepted entry or beat, and expires on the WATCHDOG-th of them
uint64_t Stream::expiry(const PhyPlan& plan) const {
  uint64_t restart = plan.start_cycle;
  const auto& bursts = bench_.phy.bursts;
  for (auto burst = bursts.rbegin(); burst != bursts.rend(); ++burst)
    if (static_cast<size_t>(burst->entry) < plan.start_entry) {
      restart = std::max(restart, burst->last_cycle);
      break;
    }
  uint32_t count = 0;
  for (uint64_t cycle : plan.refused)
    if (cycle > restart && ++count == watchdog_) return cycle;
  return 0;
}

// Entries of the job, from its start marker to the next one
void Stream::job_entries(const PendingJob& job, long& start, size_t& end) const {
  const auto& entries = bench_.phy.entries;
  start = -1;
  end = entries.size();
  for (size_t index = sb_.entry_cursor(); index < entries.size(); ++index)
    if (entries[index].kind == RYG_PHY_TIMING && entries[index].arg == kStartMarker &&
        entries[index].target == static_cast<int>(job.desc.target)) {
      start = static_cast<long>(index);
      break;
    }
  if (start < 0) return;
  for (size_t index = static_cast<size_t>(start) + 1; index < entries.size(); ++index)
    if (entries[index].kind == RYG_PHY_TIMING && entries[index].arg == kStartMarker) {
      end = index;
      break;
    }
}

// Pages whose last read is among the given whole bursts of a job
uint32_t Stream::pages_complete(const PendingJob& job,
                                const std::vector<const PhyBurst*>& bursts) const {
  const ryg::Descriptor& desc = job.desc;
  if (desc.order != ryg::ORDER_BISECTING)
    return static_cast<uint32_t>(bursts.size() / (static_cast<size_t>(desc.levels) * desc.repeat));
  const ryg::LevelEntry level = sb_.level_entry(desc);
  const uint64_t invert = level.polarity ? ~0ull : 0ull;
  uint32_t pages = 0;
  std::vector<int> offsets;
  std::vector<uint32_t> conducting;
  for (size_t index = 0; index < bursts.size(); ++index) {
    const ReadEvent& read = bench_.dies.reads[static_cast<size_t>(bursts[index]->read)];
    uint32_t count = 0;
    for (uint64_t beat : bursts[index]->beats)
      count += static_cast<uint32_t>(__builtin_popcountll(beat ^ invert));
    offsets.push_back(read.offset);
    conducting.push_back(count);
    const bool page_end =
        index + 1 == bursts.size() ||
        bench_.dies.reads[static_cast<size_t>(bursts[index + 1]->read)].row != read.row;
    if (!page_end) continue;
    int next = 0;
    if (!ryg::Model::bisect_next(desc, level, offsets, conducting, next)) ++pages;
    offsets.clear();
    conducting.clear();
  }
  return pages;
}

// Reads an abort leaves counted, by the flush rule of the reads that end
// near it. A page-ending read in doubt is settled by the completion's
// pages_done, which is the one place an aborted job shows it.
uint64_t Stream::abort_cut(const PendingJob& job, uint64_t written) {
  const uint64_t flush = bench_.phy.first_flush_from(written - 1);
  if (flush < kFlushCompleteBefore) return 0;
  long start = -1;
  size_t end = 0;
  job_entries(job, start, end);
  if (start < 0) return 0;

  std::vector<const PhyBurst*> sure;
  const PhyBurst* open = nullptr;
  for (const PhyBurst& burst : bench_.phy.bursts) {
    if (burst.entry < start || static_cast<size_t>(burst.entry) >= end) continue;
    if (!burst.complete || burst.flushed ||
        burst.beats.size() != static_cast<size_t>(burst.beats_asked))
      continue;
    if (burst.last_cycle + kFlushCompleteBefore <= flush) sure.push_back(&burst);
    else if (burst.last_cycle + kFlushDropWithin < flush) open = &burst;
  }
  const uint64_t cut = flush + 1 - kFlushCompleteBefore;
  if (!open) return cut;
  const uint32_t without = pages_complete(job, sure);
  sure.push_back(open);
  const uint32_t with = pages_complete(job, sure);
  const uint32_t seen = RYG_COMP_PAGES(sb_.read(RYG_COMP_HI));
  ++tally_["abort_read_left_open_by_the_flush"];
  return seen == with && seen != without ? flush - kFlushDropWithin : cut;
}

Outcome Stream::analyze(const PendingJob& job) {
  Outcome outcome;
  const ryg::Descriptor& desc = job.desc;
  const auto& entries = bench_.phy.entries;
  const auto& bursts = bench_.phy.bursts;

  long start = -1;
  size_t end = entries.size();
  job_entries(job, start, end);
  outcome.started = start >= 0;
  outcome.first_entry = start;
  outcome.end_entry = static_cast<long>(end);
  auto inside = [&](long index) {
    return start >= 0 && index >= start && static_cast<size_t>(index) < end;
  };
  for (const PhyBurst& burst : bursts)
    if (inside(burst.entry) && burst.complete)
      outcome.last_beat = std::max(outcome.last_beat, burst.last_cycle);

  auto candidate = [&](int status, uint64_t event, const std::string& kind) {
    if (event == 0 || (outcome.status && event >= outcome.event)) return false;
    outcome.status = status;
    outcome.event = event;
    outcome.kind = kind;
    outcome.refusal = false;
    outcome.restore_start = false;
    return true;
  };

  // PHY faults
  settle_plans();
  for (PhyPlan& plan : plans_) {
    if (plan.landed) continue;
    if (!refuses(plan.fault)) {
      if (plan.burst < 0 || static_cast<size_t>(plan.burst) >= bursts.size()) continue;
      const PhyBurst& burst = bursts[static_cast<size_t>(plan.burst)];
      if (!inside(burst.entry)) continue;
      plan.landed = true;
      if (plan.fault == Fault::kStall) {
        if (burst.complete) continue;
        const uint64_t quiet_from =
            burst.beats.empty() ? entries[static_cast<size_t>(burst.entry)].cycle
                                : burst.last_cycle;
        candidate(RYG_STATUS_PHY_TIMEOUT, quiet_from + watchdog_, fault_name(plan.fault));
      } else if (burst.fault_cycle != 0) {
        candidate(RYG_STATUS_PHY_LENGTH, burst.fault_cycle, fault_name(plan.fault));
      }
      continue;
    }
    if (!plan.fired) continue;
    const bool mine = plan.fault == Fault::kRestoreStart
                          ? job.draw.restore_start &&
                                (start < 0 || plan.start_entry <= static_cast<size_t>(start))
                          : start >= 0 && plan.start_entry > static_cast<size_t>(start) &&
                                plan.start_entry <= end;
    if (!mine) continue;
    plan.landed = true;
    if (candidate(RYG_STATUS_PHY_TIMEOUT, expiry(plan), fault_name(plan.fault))) {
      outcome.refusal = true;
      outcome.restore_start = plan.fault == Fault::kRestoreStart;
    }
  }

  // Class-map reads and result writes
  const AxiMemory& mem = bench_.mem;
  if (desc.classify) {
    const uint64_t first = desc.ref_base;
    const uint64_t last = first + static_cast<uint64_t>(desc.pages) * desc.ref_stride;
    for (const AxiErrorBeat& beat : mem.read_errors)
      if (beat.address >= first && beat.address < last) {
        candidate(RYG_STATUS_AXI_READ_ERROR, beat.cycle,
                  format("axi_read_%s", beat.resp == 3 ? "decerr" : "slverr"));
        break;
      }
  }
  for (const AxiErrorBeat& response : mem.write_errors)
    if (response.address >= desc.result_base &&
        response.address < desc.result_base + kResultArea) {
      outcome.write_error = response.cycle;
      break;
    }
  if (outcome.status || outcome.write_error)
    std::printf("job %04x: %s%s%s\n", desc.job_id,
                outcome.status ? format("%s in cycle %llu", outcome.kind.c_str(),
                                        static_cast<unsigned long long>(outcome.event)).c_str()
                               : "",
                outcome.status && outcome.write_error ? ", " : "",
                outcome.write_error ? format("write error response in cycle %llu",
                                             static_cast<unsigned long long>(outcome.write_error))
                                          .c_str()
                                    : "");
  return outcome;
}

// Reads that complete before a stop. After a length error they are the reads
// that end before the faulty beat. Otherwise the flush cycle decides: a read
// whose last beat came 13 or more cycles before it completes, one 4 or fewer
// cycles before is dropped, and one in between may go either way. The job
// record's reads_done tells which, since only one read fits in that window.
uint64_t Stream::read_cut(const PendingJob& job, const Outcome& outcome) {
  if (outcome.status == RYG_STATUS_PHY_LENGTH || outcome.status == 0) return outcome.event;
  const uint64_t flush = bench_.phy.first_flush_from(
      outcome.event > kFlushLookBack ? outcome.event - kFlushLookBack : 0);
  if (flush < kFlushCompleteBefore) return outcome.event;

  uint32_t sure = 0;
  int open = 0;
  for (const PhyBurst& burst : bench_.phy.bursts) {
    if (burst.entry < outcome.first_entry || burst.entry >= outcome.end_entry) continue;
    if (!burst.complete || burst.flushed ||
        burst.beats.size() != static_cast<size_t>(burst.beats_asked))
      continue;
    if (burst.last_cycle + kFlushCompleteBefore <= flush) ++sure;
    else if (burst.last_cycle + kFlushDropWithin < flush) ++open;
  }
  const uint64_t cut = flush + 1 - kFlushCompleteBefore;
  if (!open) return cut;
  ++errors_["read_left_open_by_the_flush"];
  const uint64_t beat1 = job.desc.result_base + RYG_MEM_JOB_RECORD + 8;
  if (bench_.mem.write_cycle(beat1) == 0) return cut;
  const uint32_t reads_done = static_cast<uint32_t>(bench_.mem.read(beat1));
  std::printf("job %04x: a read ended between 5 and 12 cycles before the flush, the record "
              "counts %u reads against %u sure ones\n",
              job.desc.job_id, reads_done, sure);
  return reads_done > sure ? flush + 1 - kFlushDropWithin - 1 : cut;
}

void Stream::apply(const PendingJob& job, const Outcome& outcome, JobOptions& options) {
  if (outcome.status) {
    options.ending = Ending::kFailed;
    options.failed_status = outcome.status;
    options.stop_cycle = read_cut(job, outcome);
    options.started = outcome.started;
    options.set_acquired = set_taken(job, outcome);
    return;
  }
  if (!outcome.write_error) return;

  // The job record is formed after the last read and before its first burst
  // is complete. A failing response between the two may or may not show in it.
  options.failed_status = RYG_STATUS_AXI_WRITE_ERROR;
  if (outcome.write_error + kWriteErrorKnown < outcome.last_beat) {
    ++errors_["record_shows_write_error"];
    return;
  }
  const uint64_t formed_by = bench_.mem.write_cycle(job.desc.result_base + RYG_MEM_JOB_RECORD);
  options.record_status = RYG_STATUS_OK;
  if (formed_by == 0 || outcome.write_error <= formed_by)
    options.record_status_alt = RYG_STATUS_AXI_WRITE_ERROR;
  ++errors_[options.record_status_alt < 0 ? "record_shows_ok" : "record_status_open"];
}

// A job that waited with both sets HELD and stopped before the release that
// ended the wait took no set. A stop within a few cycles of that release may
// go either way, and the completion tells which.
int Stream::set_taken(const PendingJob& job, const Outcome& outcome) {
  if (!job.histogram || job.set_freed == 0) return -1;
  if (outcome.event + kReleaseNear < job.set_freed) {
    ++errors_["stop_before_release"];
    return 0;
  }
  if (outcome.event > job.set_freed + kReleaseNear) return -1;
  ++errors_["stop_meets_release"];
  const uint32_t lo = sb_.read(RYG_COMP_LO);
  std::printf("job %04x: stop in cycle %llu, release in cycle %llu, set_used %u\n",
              job.desc.job_id, static_cast<unsigned long long>(outcome.event),
              static_cast<unsigned long long>(job.set_freed), RYG_COMP_SET_USED(lo));
  return RYG_COMP_SET_USED(lo) ? -1 : 0;
}

bool Stream::abort_near(uint64_t cycle) const {
  for (uint64_t written : abort_cycles_)
    if (written + kAbortNear >= cycle && written <= cycle + kAbortNear) return true;
  return false;
}

// ----------------------------------------------------------------------------
// Checks after a job that met an error
// ----------------------------------------------------------------------------
void Stream::after_completion(const PendingJob& job, const Outcome& outcome,
                              const JobReport& report, bool in_abort) {
  const ryg::Descriptor& desc = job.desc;
  const auto& flushes = bench_.phy.flush_cycles;
  if (report.first_entry >= 0) check_restore_ahead(report);
  if (!outcome.status && !outcome.write_error) return;

  // Tally
  std::string kind = outcome.status ? outcome.kind : std::string("axi_write_only");
  const bool halt = outcome.refusal &&
                    (outcome.restore_start || report.expected.pages_done == desc.pages);
  if (outcome.refusal && !outcome.restore_start)
    kind = halt ? "phy_timeout_in_restore_end" : "phy_timeout_on_entry";
  ++errors_[kind];
  if (outcome.status && outcome.write_error) ++errors_["write_error_with_" + kind];
  if (job.draw.write_part >= 0 && outcome.write_error)
    ++errors_[format("axi_write_%s_%s", job.draw.write_decode ? "decerr" : "slverr",
                     kPartNames[job.draw.write_part])];
  if (in_abort) ++errors_[kind + "_before_abort"];
  if (!outcome.status) return;
  if (outcome.restore_start && job.histogram) ++errors_["phy_restore_start_histogram"];
  if (job.histogram && !RYG_COMP_SET_USED(report.comp_lo))
    ++errors_["stop_waiting_for_set_" + kind];

  // One flush within 8 cycles of the event
  const uint64_t event = outcome.event;
  uint64_t flush = 0;
  size_t near = 0;
  for (uint64_t cycle : flushes) {
    if (cycle + kFlushLookBack < event || cycle > event + kFlushLookAhead) continue;
    ++near;
    if (!flush) flush = cycle;
  }
  std::printf("job %04x: %s in cycle %llu, flush in cycle %llu%s\n", desc.job_id,
              outcome.kind.c_str(), static_cast<unsigned long long>(event),
              static_cast<unsigned long long>(flush), halt ? ", queue halts" : "");
  if (!abort_near(event)) {
    env_.expect(near == 1, format("job %04x: %zu flush cycles around the %s in cycle %llu",
                                  desc.job_id, near, outcome.kind.c_str(),
                                  static_cast<unsigned long long>(event)));
    env_.expect(flush >= event && flush <= event + kFlushAfterEvent,
                format("job %04x: flush in cycle %llu, %s in cycle %llu", desc.job_id,
                       static_cast<unsigned long long>(flush), outcome.kind.c_str(),
                       static_cast<unsigned long long>(event)));
  }

  // Pending restore as the stop left it. Entries that transfer between the
  // stop and the flush are not judged, as after an abort.
  track_restore(event);
  const bool at_stop = restore_pending_;
  track_restore(flush ? flush : event + kFlushAfterEvent);
  if (restore_pending_ != at_stop || restore_unknown_) {
    restore_unknown_ = true;
    restore_check_.active = false;
    std::printf("job %04x: restore not judged, an entry transferred after the stop\n",
                desc.job_id);
  } else {
    // A stop between the feature command of the job's own first level change
    // and its address leaves the job's level pending, which no entry names
    if (restore_pending_ && restore_addr_next_ && report.first_entry >= 0 &&
        restore_change_entry_ > static_cast<size_t>(report.first_entry)) {
      restore_index_ = job.level_index;
      ++errors_["stop_inside_first_level_change"];
    }
    restore_check_.active = true;
    restore_check_.pending = restore_pending_;
    restore_check_.target = restore_target_;
    restore_check_.index = restore_index_;
    restore_check_.since = flush ? flush : event;
  }

  // Halt after a restore timeout, then resume
  const uint32_t state = env_.status();
  if (halt) {
    ++errors_["halted"];
    halts_since_clear_ = true;
    env_.expect((state & RYG_STATUS_HALTED) && (state & RYG_STATUS_RESTORE_PEND),
                format("job %04x: STATUS %08x after a restore timeout", desc.job_id, state));
    env_.expect(sb_.read(RYG_IRQ_STATUS) & RYG_IRQ_HALTED,
                format("job %04x: IRQ_STATUS.HALTED clear after a restore timeout", desc.job_id));
    if (in_abort) return;
    if (!pending_.empty()) {
      const size_t entries = bench_.phy.entries.size();
      bench_.run(kHaltedQuiet);
      env_.expect(bench_.phy.entries.size() == entries, "PHY entries while the queue is halted");

      // An abort flushes the queued jobs and leaves the queue halted
      if (options_.aborts && error_rng_.chance(0.3)) {
        ++errors_["abort_while_halted"];
        abort_now(true);
        return;
      }
    }
    sb_.command(RYG_CMD_RESUME);
    env_.expect(!(env_.status() & RYG_STATUS_HALTED), "HALTED set after RESUME");
    return;
  }
  if (state & RYG_STATUS_HALTED) {
    env_.expect(false, format("job %04x: STATUS %08x halted after a %s outside a restore",
                              desc.job_id, state, outcome.kind.c_str()));
    if (!in_abort) sb_.command(RYG_CMD_RESUME);
  } else if (!in_abort && pending_.empty() && !restore_unknown_) {
    env_.expect(((state & RYG_STATUS_RESTORE_PEND) != 0) == restore_pending_,
                format("job %04x: RESTORE_PEND is %d after the error, the accepted entries "
                       "leave it %d",
                       desc.job_id, (state & RYG_STATUS_RESTORE_PEND) != 0, restore_pending_));
  }
}

// The first job to start after an error runs the pending restore ahead of its
// own start template, and no level change when none is pending
void Stream::check_restore_ahead(const JobReport& report) {
  if (!restore_check_.active) return;
  restore_check_.active = false;
  const auto& entries = bench_.phy.entries;
  const uint64_t start_cycle = entries[static_cast<size_t>(report.first_entry)].cycle;
  std::vector<FeatureEvent> ahead;
  for (const FeatureEvent& feature : bench_.dies.features)
    if (feature.cycle > restore_check_.since && feature.cycle < start_cycle)
      ahead.push_back(feature);
  const uint32_t id = report.desc.job_id;
  ++errors_[restore_check_.pending ? "restore_run_by_next_job" : "no_restore_for_next_job"];
  if (!restore_check_.pending) {
    env_.expect(ahead.empty(), format("job %04x: %zu level changes ahead of its start with no "
                                      "restore pending",
                                      id, ahead.size()));
    return;
  }
  env_.expect(ahead.size() == 1, format("job %04x: %zu level changes ahead of its start, "
                                        "expected the pending restore",
                                        id, ahead.size()));
  if (ahead.empty()) return;
  const FeatureEvent& restore = ahead.back();
  env_.expect(restore.target == restore_check_.target &&
                  restore.level_index == restore_check_.index && restore.offset == 0,
              format("job %04x: restore set target %d entry %d to %d, expected target %d "
                     "entry %d to 0",
                     id, restore.target, restore.level_index, restore.offset,
                     restore_check_.target, restore_check_.index));
  bool end_template = false;
  for (int index = report.first_entry - 1; index >= 0 && !end_template; --index) {
    const PhyEntry& entry = entries[static_cast<size_t>(index)];
    if (entry.cycle <= restore.cycle) break;
    end_template = entry.kind == RYG_PHY_TIMING && entry.arg == kEndMarker &&
                   entry.target == restore_check_.target;
  }
  env_.expect(end_template, format("job %04x: restore without the job-end template", id));
}

void Stream::print_error_tally() const {
  std::string line;
  for (const auto& entry : errors_) line += format(" %s %d", entry.first.c_str(), entry.second);
  std::printf("errors reached:%s\n", line.c_str());
}

// ----------------------------------------------------------------------------
// rst_n alone, in mid-traffic
// ----------------------------------------------------------------------------
void Stream::reset_now() {
  ++resets_;
  sb_.check_equal("CNT_STALL before the reset", sb_.read(RYG_CNT_STALL), 0);
  for (const PendingJob& job : pending_) {
    sb_.allow_writes(job.desc.result_base, job.desc.result_base + kResultArea - 1);
    if (job.draw.write_part >= 0 || job.draw.read_error) ++errors_["axi_error_drawn_then_reset"];
  }
  if (errors()) {
    settle_plans();
    if (bench_.phy.refusing() || bench_.phy.refusal_armed()) ++errors_["phy_refusal_then_reset"];
    else if (phy_fault_open()) ++errors_["phy_fault_armed_at_reset"];
  }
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
  restore_unknown_ = false;
  restore_check_.active = false;
  restore_cursor_ = bench_.phy.entries.size();
  halts_since_clear_ = false;
  readback_.block_reset();
  counters_.block_reset();
  completions_since_clear_ = 0;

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
  if (errors()) set_watchdog();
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
    if (restore_addr_next_ && entry.kind == RYG_PHY_ADDR)
      restore_index_ = static_cast<int>(entry.arg) - env_.profile.feature_addr_base;
    restore_addr_next_ = false;
    if (entry.kind == RYG_PHY_CMD && entry.arg == env_.profile.feature_cmd) {
      restore_pending_ = true;
      restore_unknown_ = false;
      restore_target_ = entry.target;
      restore_addr_next_ = true;
      restore_change_entry_ = restore_cursor_;
    }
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
  jobs_total_ = static_cast<int>(rng_.range(options_.jobs_min, options_.jobs_max));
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
      const ErrorDraw draw = draw_error(desc);
      make_room();
      push(desc, draw);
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
  if (errors()) print_error_tally();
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
  options.error_rate = 0.15;
  Stream stream(env, options);
  stream.run();
});

TestRegistration random_stream_errors("random_stream_errors", [](TestEnv& env) {
  StreamOptions options;
  options.aborts = true;
  options.error_rate = 0.6;
  options.jobs_min = 60;
  options.jobs_max = 100;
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
