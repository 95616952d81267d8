// ============================================================================
// rrs_channel.cpp
// Die ownership and state checker on the PHY entries
// ============================================================================

#include "rrs_channel.h"

#include <algorithm>

#include "ryg_rrs_regs.h"

namespace tb::rrs {

// A presented entry or an open burst idle this long is taken as the cause of
// the next flush
constexpr uint64_t kStallCycles = 8;
// Registered timer and status paths
constexpr uint64_t kPollSlack = 2;

void ChannelChecker::violation(int die, const std::string& message) {
  ++violations;
  errors_->add("channel", format("cycle %llu: die %d: %s",
                                 static_cast<unsigned long long>(*cycle_), die, message.c_str()));
}

// ----------------------------------------------------------------------------
// Block events
// ----------------------------------------------------------------------------
void ChannelChecker::on_reset() {
  for (auto& die : dies_) die = DieState();
  flush_due_ = false;
  template_ = Template::kNone;
  burst_open_ = false;
  presented_ = false;
}

// A poll that showed ready between the abort and its flush keeps its die
// known, because the block may take its result after the abort
void ChannelChecker::on_abort(uint64_t abort_cycle) {
  for (auto& die : dies_) {
    die.known = die.last_ready > abort_cycle;
    die.episode = Episode::kNone;
    die.ready_for_data = false;
    die.poll_seen = false;
    die.busy_polls = 0;
  }
}

void ChannelChecker::lose_die(int die, bool owner_ends) {
  DieState& state = dies_[die & 3];
  state.known = false;
  state.poll_seen = false;
  state.busy_polls = 0;
  state.ready_for_data = false;
  if (owner_ends || state.episode == Episode::kReading) state.episode = Episode::kNone;
  else if (state.episode == Episode::kDataOut) state.episode = Episode::kSensing;
}

void ChannelChecker::on_presented(bool valid, uint32_t entry) {
  if (!valid) {
    presented_ = false;
    return;
  }
  if (!presented_ || entry != presented_entry_) presented_since_ = *cycle_;
  presented_ = true;
  presented_entry_ = entry;
}

void ChannelChecker::check_flush_due() {
  if (flush_due_ && *cycle_ > flush_by_) {
    flush_due_ = false;
    violation(flush_die_, "no flush within 8 cycles of a length error or status fail");
  }
}

// An idle PHY refused the presented entry in each of the last kStallCycles
// cycles, so the entry, not a burst or an error, stalled the channel
bool ChannelChecker::refused_throughout(const PhyModel& phy) const {
  const auto& refused = phy.refused_cycles;
  if (refused.size() < kStallCycles || *cycle_ < kStallCycles) return false;
  const uint64_t first = *cycle_ - kStallCycles;
  const auto from = std::lower_bound(refused.begin(), refused.end(), first);
  const auto to = std::lower_bound(refused.begin(), refused.end(), *cycle_);
  return to - from == static_cast<std::ptrdiff_t>(kStallCycles);
}

void ChannelChecker::on_flush(const PhyModel& phy) {
  // A length error or status fail already ended its owner, so the flush
  // only cuts the operation in progress
  const bool error_flush = flush_due_;
  flush_due_ = false;
  // A stalled entry or burst names the die whose owner the watchdog ends
  int cause = -1;
  if (!error_flush && presented_ && *cycle_ - presented_since_ >= kStallCycles &&
      refused_throughout(phy))
    cause = static_cast<int>(RYG_RRS_PHY_ENTRY_TARGET(presented_entry_));
  if (!error_flush && burst_open_ && phy.in_dout() && *cycle_ - burst_activity_ >= kStallCycles)
    cause = template_die_;
  // A poll or data-out template that ended without its DOUT ends its owner
  if (!error_flush && cause < 0 && !presented_ && !burst_open_ &&
      (template_ == Template::kPoll || template_ == Template::kDataOut))
    cause = template_die_;

  if (template_ != Template::kNone) lose_die(template_die_, cause == template_die_);
  if (cause >= 0 && cause != template_die_) lose_die(cause, true);
  if (cause >= 0 && cause == template_die_ && template_ == Template::kNone) lose_die(cause, true);
  template_ = Template::kNone;
  burst_open_ = false;
  presented_ = false;
}

// ----------------------------------------------------------------------------
// Entries
// ----------------------------------------------------------------------------
void ChannelChecker::start_read_op(int die, const char* what) {
  DieState& state = dies_[die];
  if (!state.known) violation(die, format("%s on a die of unknown state", what));
  if (state.episode == Episode::kSensing || state.episode == Episode::kDataOut)
    violation(die, format("%s while another read owns the die", what));
  state.episode = Episode::kReading;
}

void ChannelChecker::on_entry(const PhyEntry& entry) {
  const int die = entry.target & 3;
  if (presented_) presented_ = false;

  if (entry.kind == static_cast<int>(RYG_RRS_PHY_CMD)) {
    const uint8_t byte = static_cast<uint8_t>(entry.arg);
    const bool same = template_die_ == die;
    if (byte == profile_.read_confirm && template_ == Template::kRead && same) {
      dies_[die].episode = Episode::kSensing;
      dies_[die].read_done = entry.cycle;
      dies_[die].poll_seen = false;
      dies_[die].ready_for_data = false;
      template_ = Template::kNone;
      ++array_reads;
      return;
    }
    if (byte == profile_.column_confirm && template_ == Template::kDataOut && same) return;
    if (byte == profile_.feature_cmd) {
      start_read_op(die, "level change");
      template_ = Template::kLevel;
    } else if (byte == profile_.read_cmd) {
      start_read_op(die, "array read");
      template_ = Template::kRead;
    } else if (byte == profile_.status_cmd || byte == profile_.status_row_cmd) {
      // Poll timers, with one cycle of slack for the registered timer
      const DieState& state = dies_[die];
      if (state.known && state.episode == Episode::kSensing && !state.poll_seen &&
          entry.cycle + 1 < state.read_done + config_->poll_delay)
        violation(die, format("first poll %llu cycles after the array read, POLL_DELAY is %u",
                              static_cast<unsigned long long>(entry.cycle - state.read_done),
                              config_->poll_delay));
      // An unknown die starts a new series at once when a request comes to wait
      // for it, so only the polls of an owned die are timed
      if (state.known && state.episode == Episode::kSensing && state.poll_seen &&
          state.last_busy && entry.cycle + 1 < state.last_poll + config_->poll_interval)
        violation(die, format("poll %llu cycles after a busy status, POLL_INTERVAL is %u",
                              static_cast<unsigned long long>(entry.cycle - state.last_poll),
                              config_->poll_interval));
      template_ = Template::kPoll;
      ++polls;
    } else if (byte == profile_.column_cmd) {
      DieState& state = dies_[die];
      if (!state.known) violation(die, "data-out on a die of unknown state");
      else if (state.episode != Episode::kSensing)
        violation(die, "data-out with no read of its own");
      else if (!state.ready_for_data) violation(die, "data-out before a poll showed ready");
      state.episode = Episode::kDataOut;
      template_ = Template::kDataOut;
      ++data_outs;
    } else {
      violation(die, format("command %02Xh outside the programmed templates", byte));
      template_ = Template::kNone;
    }
    template_die_ = die;
    return;
  }

  if (template_ == Template::kNone || template_die_ != die) {
    violation(die, format("entry kind %d outside a template of its die", entry.kind));
    return;
  }
  if (entry.kind == static_cast<int>(RYG_RRS_PHY_DOUT)) {
    if (template_ != Template::kPoll && template_ != Template::kDataOut)
      violation(die, "DOUT inside a level change or array read");
    burst_open_ = true;
    burst_activity_ = entry.cycle;
  }
}

void ChannelChecker::on_beat() { burst_activity_ = *cycle_; }

void ChannelChecker::on_burst_end(const PhyBurst& burst) {
  const int die = burst.target & 3;
  DieState& state = dies_[die];
  burst_open_ = false;
  if (burst.flushed && !burst.complete && burst.fault_cycle == 0) return;
  if (template_die_ == die) template_ = Template::kNone;

  // Length faults end the owner of the burst
  if (!burst.complete) {
    lose_die(die, true);
    flush_due_ = true;
    flush_by_ = *cycle_ + 9;
    flush_die_ = die;
    return;
  }

  if (!burst.status) {
    state.episode = Episode::kNone;
    state.ready_for_data = false;
    return;
  }
  const unsigned status = static_cast<unsigned>(burst.beats.at(0) & 0xFF);
  const unsigned ready_mask = static_cast<unsigned>(config_->ready_mask) & 0xFF;
  const unsigned fail_mask = static_cast<unsigned>(config_->fail_mask) & 0xFF;
  const bool ready = (status & ready_mask) == ready_mask;
  state.poll_seen = true;
  state.last_poll = *cycle_;
  state.last_busy = !ready;
  if (ready) {
    state.busy_polls = 0;
    state.last_ready = *cycle_;
    if (state.episode == Episode::kSensing && (status & fail_mask) != 0) {
      lose_die(die, true);
      flush_due_ = true;
      flush_by_ = *cycle_ + 9;
      flush_die_ = die;
      return;
    }
    state.known = true;
    if (state.episode == Episode::kSensing) state.ready_for_data = true;
    return;
  }
  ++state.busy_polls;
  if (config_->poll_limit != 0 && state.busy_polls >= static_cast<int>(config_->poll_limit)) {
    ++poll_limits_reached[static_cast<size_t>(die)];
    lose_die(die, true);
    state.poll_seen = true;
    state.last_poll = *cycle_;
    state.last_busy = true;
  }
}

// ----------------------------------------------------------------------------
// Views
// ----------------------------------------------------------------------------
bool ChannelChecker::poll_due(int die, bool request_waiting) const {
  const DieState& state = dies_[die & 3];
  const uint64_t now = *cycle_;
  if (!state.known) {
    if (!request_waiting) return false;
    return !state.poll_seen || now >= state.last_poll + config_->poll_interval + kPollSlack;
  }
  if (state.episode != Episode::kSensing || state.ready_for_data) return false;
  if (!state.poll_seen) return now >= state.read_done + config_->poll_delay + kPollSlack;
  return state.last_busy && now >= state.last_poll + config_->poll_interval + kPollSlack;
}

bool ChannelChecker::data_out_due(int die) const {
  const DieState& state = dies_[die & 3];
  return state.known && state.episode == Episode::kSensing && state.ready_for_data;
}

int ChannelChecker::data_outs_open() const {
  int open = 0;
  for (const auto& state : dies_) open += state.episode == Episode::kDataOut;
  return open;
}

}  // namespace tb::rrs
