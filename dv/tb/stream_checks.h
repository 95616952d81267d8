// ============================================================================
// stream_checks.h
// Bin readback and counter checks of the random streams
// ============================================================================

#ifndef STREAM_CHECKS_H
#define STREAM_CHECKS_H

#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "test_env.h"

namespace tb {

// ----------------------------------------------------------------------------
// Bins and above-range counts read by the host while jobs run
// ----------------------------------------------------------------------------
class BinReadback {
 public:
  explicit BinReadback(TestEnv& env) : env_(env) {}

  // A few reads of either set at the current cycle
  void sample(Rng& rng);

  // Called after every completion the stream takes, in queue order
  void job_finished(const JobReport& report);
  void abort_written(uint64_t cycle);
  void block_reset();

  void print_figures();

 private:
  // One bin or above-range read, with STATUS read just before and after
  struct Sample {
    int set = 0;
    int context = 0;
    int bin = 0;                 // kBins is the above-range count
    uint32_t value = 0;
    uint64_t start = 0;          // cycles of the read itself
    uint64_t end = 0;
    uint64_t bracket_start = 0;  // cycles of the STATUS reads around it
    uint64_t bracket_end = 0;
    int state_before = 0;
    int state_after = 0;
    uint64_t job = 0;            // next job to post, counted from the start
    bool idle = false;           // no job active or queued around the read
  };

  struct Contents {
    ryg::HistSet hist;
    bool known = false;
    const char* unknown = "set contents undefined since reset";
  };

  // What a histogram job did to its set
  struct Fill {
    const JobReport* report = nullptr;
    bool phy_known = false;
    bool has_dout = false;
    uint64_t first_dout = 0;     // transfer of the first DOUT entry
    bool partial = false;        // a whole burst that the model did not count
    uint64_t partial_first = 0;
    bool final_known = false;    // the model's contents were in the set at DRAIN
    bool aborted = false;
    uint64_t abort_cycle = 0;
    std::vector<std::pair<uint64_t, const ryg::ReadCounts*>> reads;  // last beat, counts
    int last_offset = 0;
  };

  void note(Sample& read, uint32_t before, uint32_t after);
  static uint32_t value_of(const ryg::HistSet& hist, int context, int bin);
  static std::string where(const Sample& sample);
  Fill describe_fill(const JobReport& report) const;
  uint64_t upper_bound(const Fill& fill, const Sample& sample, bool& bounded) const;

  void judge(const Sample& sample, const JobReport* report, const Fill* fill);
  void judge_settled(const Sample& sample, const Contents& contents, const char* rule);
  void judge_fill(const Sample& sample, const Fill& fill);
  void settle_idle();
  void unjudged(const std::string& reason, uint64_t count = 1);
  int pick_bin(Rng& rng, int set, int context);

  TestEnv& env_;
  std::deque<Sample> pending_;
  Contents contents_[2];
  uint64_t reported_ = 0;
  std::vector<uint64_t> aborts_;

  // Last value of each bin read after the clear of the running fill
  std::map<int, uint32_t> fill_values_;
  std::vector<int> recent_;

  uint64_t reads_ = 0;
  uint64_t rising_checks_ = 0;
  std::map<std::string, uint64_t> judged_;
  std::map<std::string, uint64_t> unjudged_;
};

// ----------------------------------------------------------------------------
// CNT_PAGES, CNT_READS and CNT_STRAY since the last clear
// ----------------------------------------------------------------------------
class CounterLedger {
 public:
  explicit CounterLedger(TestEnv& env) : env_(env) {}

  // CMD.CLEAR_COUNTERS written on a quiet block
  void cleared();

  // Called after every completion the stream takes, in queue order
  void job_finished(const JobReport& report);
  void abort_written(uint64_t cycle);
  void block_reset();

  // Compare the counters of a quiet block
  void check();

  // Stray beats since the clear, and whether the PHY's own count of the beats
  // it sent outside a burst gives them
  uint64_t stray_beats() const;
  bool stray_known() const {
    return stray_beats() == env_.bench.phy.stray_beats_sent - stray_base_;
  }

 private:
  struct Interval {
    uint64_t low = 0;
    uint64_t high = 0;
  };

  void stopped_job(const JobReport& report, Interval& reads);

  TestEnv& env_;
  uint64_t pages_ = 0;
  Interval reads_;
  uint64_t stray_base_ = 0;
  size_t burst_base_ = 0;
  std::vector<uint64_t> abort_setups_;

  // Figures
  uint64_t stopped_jobs_ = 0;
  uint64_t aborts_on_time_ = 0;
  uint64_t reads_open_ = 0;
};

}  // namespace tb

#endif
