// ============================================================================
// stream_checks.h
// Bin readback and counter checks of the random streams
// ============================================================================

#ifndef STREAM_CHECKS_H
#define STREAM_CHECKS_H

#include <cstdint>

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

  void print_figures() const;

 private:
  TestEnv& env_;
  int held_checks_ = 0;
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

  // The stray beats since base are known exactly
  bool stray_known() const { return exact_; }

 private:
  TestEnv& env_;
  bool exact_ = false;
  uint64_t pages_ = 0;
  uint64_t reads_ = 0;
  uint64_t stray_base_ = 0;
};

}  // namespace tb

#endif
