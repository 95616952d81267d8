// ============================================================================
// rrs_scoreboard.h
// Request, read and delivery checks of the sequencer
// ============================================================================

#ifndef RRS_SCOREBOARD_H
#define RRS_SCOREBOARD_H

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "ryg_rrs_model.h"
#include "tb_log.h"

namespace tb::rrs {

class RrsScoreboard {
 public:
  explicit RrsScoreboard(ErrorLog* errors);
  ~RrsScoreboard();
  RrsScoreboard(const RrsScoreboard&) = delete;
  RrsScoreboard& operator=(const RrsScoreboard&) = delete;

  // Register image, as written through APB. HISTORY entries that did not
  // change since the last call keep the scoreboard's own hardware updates.
  void set_config(const RrsConfigImage& config);
  const RrsConfigImage& config() const { return config_; }

  // Host and channel events
  void on_request(uint64_t cycle, const RrsRequest& request);
  void on_array_read(uint64_t cycle, int die, uint32_t row,
                     const std::array<int, kLevelEntries>& applied_offsets);
  void on_data_out(uint64_t cycle, int die, uint32_t row, uint32_t column,
                   const std::vector<uint64_t>& raw_beats, bool complete);
  void on_llr_beat(uint64_t cycle, int tag, const std::array<int, kBeatCells>& llrs, bool last,
                   bool aborted);
  void on_verdict(uint64_t cycle, int tag, bool pass, uint16_t info);
  void on_completion(uint64_t cycle, const RrsCompletion& completion);
  void on_abort(uint64_t cycle);
  // The flush of the latest CMD.ABORT
  void on_abort_flush(uint64_t cycle);
  void on_reset(uint64_t cycle);

  // HISTORY read back through APB, checked against the predicted entry
  void on_history_read(uint64_t cycle, int group, int value);
  int history(int group) const { return history_[group]; }

  // Completion statuses that the bench provokes (PHY_TIMEOUT, PHY_LENGTH,
  // STATUS_FAIL, DIE_TIMEOUT), one bit per status code. A completion with such
  // a status is accepted where the request's state allows it. VERDICT_TIMEOUT
  // needs no bit, because it follows from the register and the verdict's delay.
  void tolerate_statuses(uint32_t status_mask) { tolerated_ = status_mask; }

  // End of test: everything accepted has completed and been checked
  void finish();

  // Queries for tests
  bool idle() const;
  size_t running() const;
  uint64_t requests() const { return count_requests_; }
  uint64_t completions() const { return count_completions_; }
  uint64_t array_reads() const { return count_reads_; }
  uint64_t repeated_reads() const { return count_repeated_reads_; }
  uint64_t deliveries() const { return count_deliveries_; }
  uint64_t aborted_deliveries() const { return count_aborted_deliveries_; }
  uint64_t verdicts_matched() const { return count_matched_; }
  uint64_t verdicts_late() const { return count_late_; }
  uint64_t abort_reads() const { return count_abort_reads_; }
  uint64_t verdicts_stray() const { return count_stray_; }
  uint64_t soft_attempts() const { return count_soft_; }
  uint64_t history_writes() const { return count_history_writes_; }

 private:
  struct Option;
  struct Tracked;
  struct DataOut;
  struct Delivery;
  struct Verdict;

  // Delivery tag held from the first beat to its verdict
  struct Reservation {
    uint64_t request  = 0;
    uint64_t end      = 0;
    bool     complete = false;
    bool     paired   = false;
    bool     cut      = false;
  };

  void error(uint64_t cycle, const std::string& message);
  Tracked* find(uint64_t id);
  void pump(bool force);
  bool pair_deliveries();
  bool apply_verdicts();
  bool match_completions(bool force);
  void check_delivery(const DataOut& data_out, const Delivery& delivery);
  std::vector<RrsConfigImage> llr_candidates(uint64_t cycle, size_t beats) const;
  void verdict_matched(uint64_t cycle, Tracked& request, const Verdict& verdict,
                       uint64_t delivery_end);
  void history_written(uint64_t cycle, int group, int step);
  bool completion_fits(const Tracked& request, uint64_t cycle, const RrsCompletion& completion,
                       std::string& why) const;
  void retire(Tracked& request);
  std::string describe(const Tracked& request) const;
  bool in_abort_flush(uint64_t cycle) const;
  bool read_matches(const Option& option, const RrsRequest& request, uint32_t row,
                    const std::array<int, kLevelEntries>& applied) const;
  void check_shared_levels(uint64_t cycle, int die, const Tracked& request, const Option& option,
                           const std::array<int, kLevelEntries>& applied);

  ErrorLog* errors_;
  RrsConfigImage config_{};
  RrsConfigImage written_{};
  std::deque<RrsConfigImage> versions_;
  std::deque<std::pair<uint64_t, RrsConfigImage>> llr_versions_;
  std::array<int, kGroups> history_{};
  std::array<int, kGroups> history_before_{};
  std::array<uint64_t, kGroups> history_cycle_{};
  std::array<bool, kGroups> history_changed_{};
  uint32_t tolerated_ = 0;

  uint64_t next_id_ = 1;
  std::deque<std::unique_ptr<Tracked>> requests_;
  std::deque<std::unique_ptr<DataOut>> data_outs_;
  std::deque<std::unique_ptr<Delivery>> deliveries_;
  std::unique_ptr<Delivery> open_delivery_;
  std::deque<std::unique_ptr<Verdict>> verdicts_;
  std::deque<std::pair<uint64_t, RrsCompletion>> completions_;
  std::map<int, Reservation> reserved_;
  std::array<uint64_t, kDies> die_owner_{};
  std::array<std::array<int, kLevelEntries>, kDies> die_applied_{};
  std::array<bool, kDies> die_applied_valid_{};
  uint64_t last_cycle_ = 0;
  uint64_t last_abort_ = 0;
  bool abort_seen_ = false;
  bool abort_flushed_ = false;
  uint64_t abort_flush_ = 0;

  uint64_t count_requests_ = 0;
  uint64_t count_completions_ = 0;
  uint64_t count_reads_ = 0;
  uint64_t count_repeated_reads_ = 0;
  uint64_t count_deliveries_ = 0;
  uint64_t count_aborted_deliveries_ = 0;
  uint64_t count_matched_ = 0;
  uint64_t count_late_ = 0;
  uint64_t count_abort_reads_ = 0;
  uint64_t count_stray_ = 0;
  uint64_t count_soft_ = 0;
  uint64_t count_history_writes_ = 0;
};

}  // namespace tb::rrs

#endif
