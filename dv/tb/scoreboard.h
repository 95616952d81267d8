// ============================================================================
// scoreboard.h
// Job bookkeeping and comparison with the reference model
// ============================================================================

#ifndef SCOREBOARD_H
#define SCOREBOARD_H

#include <cstdint>
#include <deque>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "ryg_model.h"
#include "vendor_profile.h"

namespace tb {

enum class Ending { kNormal, kFailed, kAborted, kFlushed };

struct JobOptions {
  Ending ending = Ending::kNormal;
  int failed_status = 0;       // with kFailed, and AXI_WRITE_ERROR with kNormal
  bool readback = true;        // read the set back through APB
  bool llr_registers = true;   // compare LLR_* with the model's latest run
  int set_acquired = -1;       // aborted jobs, -1 takes "any DOUT started"; failed jobs, 0 none
  bool started = true;         // the job reached its start template
  uint64_t limit = 4000000;    // cycles to wait for the completion
  uint64_t stop_cycle = 0;     // a burst whose last beat is not before it did not complete
  int record_status = -1;      // status in the job record, -1 as in the completion
  int record_status_alt = -1;  // another status the job record may hold
};

struct ObservedRead {
  int burst = -1;
  uint32_t row = 0;
  int offset = 0;
  bool complete = false;
};

struct JobReport {
  ryg::Descriptor desc;
  ryg::Expected expected;
  uint32_t comp_lo = 0;
  uint32_t comp_hi = 0;
  std::vector<ryg::PageObs> pages;
  std::vector<std::vector<ObservedRead>> reads;
  ryg::HistSet readback;
  bool readback_done = false;
  int first_entry = -1;
  int end_entry = -1;
  uint64_t completion_cycle = 0;  // cycle after the entry was popped
  bool ok = true;
};

class Scoreboard {
 public:
  explicit Scoreboard(Bench& bench) : bench_(bench) {}

  // Registers
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data);
  void command(uint32_t bit) { write(0x0008, bit); }

  void load_tables(const TableImage& image);
  const TableImage& tables() const { return tables_; }
  ryg::LevelEntry level_entry(const ryg::Descriptor& desc) const;

  // Jobs. push() returns the PSLVERR of the CMD.PUSH write.
  bool push(const ryg::Descriptor& desc, bool expect_refused = false);
  bool wait_completion(uint32_t& lo, uint32_t& hi, uint64_t limit);
  JobReport finish(const JobOptions& options = JobOptions());
  size_t pending() const { return queue_.size(); }
  void release_set(int set);

  // Block reset with rst_n; the model and the queue start over
  void note_block_reset();
  void allow_writes(uint64_t first, uint64_t last) { allowed_.push_back({first, last}); }

  // Checks
  void fail(const std::string& message);
  int failures() const { return failures_; }
  void check_equal(const std::string& what, uint64_t seen, uint64_t expected);
  void check_unexpected_writes();
  ryg::HistSet read_set(int set);
  void check_llr_registers(const ryg::Expected& expected);
  ryg::Model& model() { return model_; }

  // Index of the PHY entry where the next job's entries are looked for
  size_t entry_cursor() const { return entry_cursor_; }

  // Figures, every sweep order included in largest_gap
  uint64_t largest_gap = 0;
  // With this set, largest_gap leaves out the cycles in which the PHY refused
  // the presented entry, and largest_raw_gap keeps the gap as seen
  bool gap_excludes_phy_refusals = false;
  uint64_t largest_raw_gap = 0;
  uint64_t gap_samples = 0;
  uint64_t largest_bisect_gap = 0;
  uint64_t bisect_gap_samples = 0;
  uint64_t offsets_checked = 0;
  void print_figures() const;

 private:
  struct Ticket {
    ryg::Descriptor desc;
    ryg::LevelEntry level;
    bool valid = true;
    uint64_t push_cycle = 0;
  };

  void gather(const Ticket& ticket, JobReport& report, bool partial_allowed, uint64_t stop_cycle);
  void compare_memory(const Ticket& ticket, const JobOptions& options, JobReport& report);
  void check_invariants(const Ticket& ticket, const JobOptions& options, JobReport& report);
  void measure_gaps(const Ticket& ticket, const JobReport& report);
  void check_level_changes(const Ticket& ticket, const JobReport& report);

  Bench& bench_;
  ryg::Model model_;
  TableImage tables_;
  std::deque<Ticket> queue_;
  size_t entry_cursor_ = 0;
  size_t burst_cursor_ = 0;
  std::set<uint64_t> expected_addresses_;
  std::vector<std::pair<uint64_t, uint64_t>> allowed_;
  int failures_ = 0;
};

}  // namespace tb

#endif
