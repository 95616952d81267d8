// ============================================================================
// stream_checks.cpp
// Bin readback and counter checks of the random streams
// ============================================================================

#include "stream_checks.h"

#include "ryg_rls_regs.h"

namespace tb {

// ----------------------------------------------------------------------------
// Bin readback
// ----------------------------------------------------------------------------
void BinReadback::sample(Rng& rng) {
  Scoreboard& sb = env_.sb;
  for (int k = 0; k < 6; ++k) {
    const int set = static_cast<int>(rng.range(0, 1));
    const int context = static_cast<int>(rng.range(0, 1));
    if (rng.chance(0.2)) sb.read(RYG_ABOVE(set, context));
    else sb.read(RYG_HIST(set, context, static_cast<int>(rng.range(0, 255))));
  }

  // A HELD set does not change until it is released
  for (int set = 0; set < 2; ++set) {
    if (sb.model().set_state(set) != ryg::SET_HELD || !sb.model().set_contents_known(set))
      continue;
    ++held_checks_;
    const ryg::HistSet& want = sb.model().set_contents(set);
    for (int k = 0; k < 8; ++k) {
      const int bin = static_cast<int>(rng.range(0, ryg::kBins));
      const int context = static_cast<int>(rng.range(0, 1));
      if (bin == ryg::kBins) {
        sb.check_equal(format("held set %d above count %c", set, context ? 'B' : 'A'),
                       sb.read(RYG_ABOVE(set, context)), context ? want.above_b : want.above_a);
      } else {
        sb.check_equal(format("held set %d bin %d %c", set, bin - 128, context ? 'B' : 'A'),
                       sb.read(RYG_HIST(set, context, bin)), context ? want.b[bin] : want.a[bin]);
      }
    }
  }
}

void BinReadback::job_finished(const JobReport&) {}

void BinReadback::abort_written(uint64_t) {}

void BinReadback::block_reset() {}

void BinReadback::print_figures() const {
  std::printf("readback: %d held-set checks\n", held_checks_);
}

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------
void CounterLedger::cleared() {
  exact_ = true;
  pages_ = 0;
  reads_ = 0;
  stray_base_ = env_.bench.phy.stray_beats_sent;
}

void CounterLedger::job_finished(const JobReport& report) {
  pages_ += report.expected.pages_done;
  reads_ += report.expected.reads_done;
}

void CounterLedger::abort_written(uint64_t) { exact_ = false; }

void CounterLedger::block_reset() { cleared(); }

void CounterLedger::check() {
  Scoreboard& sb = env_.sb;
  sb.check_equal("CNT_STALL", sb.read(RYG_CNT_STALL), 0);
  if (!exact_) return;
  sb.check_equal("CNT_PAGES", sb.read(RYG_CNT_PAGES), pages_);
  sb.check_equal("CNT_READS", sb.read(RYG_CNT_READS), reads_);
  sb.check_equal("CNT_STRAY", sb.read(RYG_CNT_STRAY),
                 env_.bench.phy.stray_beats_sent - stray_base_);
}

}  // namespace tb
