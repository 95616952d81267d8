// ============================================================================
// rrs_channel.h
// Die ownership and state checker on the PHY entries
// ============================================================================

#ifndef RRS_CHANNEL_H
#define RRS_CHANNEL_H

#include <array>
#include <cstdint>

#include "phy_model.h"
#include "ryg_rrs_model.h"
#include "tb_log.h"
#include "vendor_profile.h"

namespace tb::rrs {

class ChannelChecker {
 public:
  enum class Episode { kNone, kReading, kSensing, kDataOut };
  enum class Template { kNone, kLevel, kRead, kPoll, kDataOut };

  ChannelChecker(const uint64_t* cycle, ErrorLog* errors, const RrsConfigImage* config)
      : cycle_(cycle), errors_(errors), config_(config) {}

  void set_profile(const VendorProfile& profile) { profile_ = profile; }

  // Events, in the order the bench sees them in a cycle
  void on_reset();
  // At the flush of an abort written at abort_cycle
  void on_abort(uint64_t abort_cycle);
  void on_presented(bool valid, uint32_t entry);
  void on_flush(const PhyModel& phy);
  void on_entry(const PhyEntry& entry);
  void on_beat();
  void on_burst_end(const PhyBurst& burst);

  // A length error or status fail must be followed by a flush within 8 cycles
  void check_flush_due();

  // Views for the bench's figures
  bool known(int die) const { return dies_[die & 3].known; }
  Episode episode(int die) const { return dies_[die & 3].episode; }
  bool poll_due(int die, bool request_waiting) const;
  bool data_out_due(int die) const;
  bool template_open() const { return template_ != Template::kNone; }
  int data_outs_open() const;

  std::array<uint64_t, 4> poll_limits_reached{};
  uint64_t violations = 0;
  uint64_t polls = 0;
  uint64_t array_reads = 0;
  uint64_t data_outs = 0;

 private:
  struct DieState {
    bool known = false;
    Episode episode = Episode::kNone;
    uint64_t read_done = 0;
    bool poll_seen = false;
    bool last_busy = false;
    uint64_t last_poll = 0;
    uint64_t last_ready = 0;  // status beat of the latest ready poll
    bool ready_for_data = false;
    int busy_polls = 0;
  };

  void violation(int die, const std::string& message);
  void start_read_op(int die, const char* what);
  void lose_die(int die, bool owner_ends);
  bool refused_throughout(const PhyModel& phy) const;

  const uint64_t* cycle_;
  ErrorLog* errors_;
  const RrsConfigImage* config_;
  VendorProfile profile_;
  std::array<DieState, 4> dies_{};

  Template template_ = Template::kNone;
  int template_die_ = 0;
  bool burst_open_ = false;
  uint64_t burst_activity_ = 0;
  bool flush_due_ = false;
  uint64_t flush_by_ = 0;
  int flush_die_ = 0;
  bool presented_ = false;
  uint32_t presented_entry_ = 0;
  uint64_t presented_since_ = 0;
};

}  // namespace tb::rrs

#endif
