// ============================================================================
// phy_model.cpp
// Digital NAND PHY model with command and read-data streams
// ============================================================================

#include "phy_model.h"

#include "ryg_rls_regs.h"

namespace tb {

PhyModel::PhyModel(uint64_t seed, DieArray* dies, const uint64_t* cycle, ErrorLog* errors)
    : rng_(mix_seed(seed, 0x706879ull)), dies_(dies), cycle_(cycle), errors_(errors) {}

void PhyModel::error(const std::string& message) {
  errors_->add("phy", format("cycle %llu: %s", static_cast<unsigned long long>(*cycle_),
                             message.c_str()));
}

// ----------------------------------------------------------------------------
// Outputs of this cycle
// ----------------------------------------------------------------------------
void PhyModel::prepare_beat() {
  if (beat_offered_) return;
  if (trailing_left_ > 0) {
    beat_data_ = (*dies_)[target_].next_beat();
    beat_last_ = false;
    beat_offered_ = true;
    return;
  }
  if (state_ != State::kDout || latency_left_ > 0) return;
  if (static_cast<int>(bursts.size()) - 1 == stall_burst_ && beat_index_ >= stall_beats_) return;
  if (beat_index_ > 0 && gap_probability > 0.0 && rng_.chance(gap_probability)) return;

  beat_data_ = (*dies_)[target_].next_beat();
  const int number = beat_index_ + 1;
  if (active_fault_ == LengthFault::kEarly) beat_last_ = number == fault_beat_;
  else if (active_fault_ == LengthFault::kLate) beat_last_ = number == beats_total_ + 1;
  else beat_last_ = number == beats_total_;
  beat_offered_ = true;
}

void PhyModel::drive(PhyOut& out) {
  if (state_ == State::kWaitRb && (*dies_)[target_].ready()) state_ = State::kIdle;
  if (state_ == State::kWait && wait_left_ == 0) state_ = State::kIdle;

  prepare_beat();
  out_cmd_ready_ = state_ == State::kIdle && trailing_left_ == 0;
  if (out_cmd_ready_ && refusing_) {
    out_cmd_ready_ = false;
    idle_refusal_ = true;
  } else if (out_cmd_ready_ && cmd_ready_probability < 1.0) {
    out_cmd_ready_ = rng_.chance(cmd_ready_probability);
    idle_refusal_ = !out_cmd_ready_;
  } else {
    idle_refusal_ = false;
  }
  out.cmd_ready = out_cmd_ready_;
  out.data_valid = beat_offered_;
  out.data = beat_offered_ ? beat_data_ : 0;
  out.data_last = beat_offered_ && beat_last_;
}

// ----------------------------------------------------------------------------
// Refused entries
// ----------------------------------------------------------------------------
void PhyModel::refuse_entries(int burst_number, int accepted) {
  refuse_entries_for(burst_number, accepted, 0);
}

void PhyModel::refuse_entries_for(int burst_number, int accepted, int cycles) {
  refuse_armed_ = true;
  refusing_ = false;
  refuse_burst_ = burst_number;
  refuse_left_ = accepted;
  refuse_limit_ = cycles > 0 ? static_cast<size_t>(cycles) : 0;
  if (burst_number < 0 && accepted <= 0) start_refusal();
}

void PhyModel::start_refusal() {
  refusing_ = true;
  refusal_start_cycle = *cycle_;
  refusal_start_entry = entries.size();
  refusal_cycles.clear();
}

// ----------------------------------------------------------------------------
// Delayed beats
// ----------------------------------------------------------------------------
void PhyModel::arm_delay(int burst_number, int beat, int cycles) {
  delay_burst_ = burst_number;
  delay_beat_ = beat > 1 ? beat : 0;
  delay_cycles_ = cycles > 1 ? cycles : 1;
}

// ----------------------------------------------------------------------------
// Clock edge
// ----------------------------------------------------------------------------
void PhyModel::check_entry(uint32_t entry) {
  const unsigned kind = RYG_PHY_ENTRY_KIND(entry);
  const unsigned arg = RYG_PHY_ENTRY_ARG(entry);
  if (kind == 7) error(format("reserved entry kind, entry %06X", entry));
  if ((kind == RYG_PHY_CMD || kind == RYG_PHY_ADDR || kind == RYG_PHY_DIN) && (arg >> 8) != 0)
    error(format("byte entry with arg[15:8] set, entry %06X", entry));
  if (kind == RYG_PHY_DOUT && ((arg >> 12) != 0 || arg == 0 || arg > 2560))
    error(format("DOUT length out of range, entry %06X", entry));
  if (kind == RYG_PHY_WAIT_RB && arg != 0) error(format("WAIT_RB with arg, entry %06X", entry));
}

void PhyModel::accept(uint32_t entry) {
  check_entry(entry);
  const int kind = static_cast<int>(RYG_PHY_ENTRY_KIND(entry));
  const unsigned arg = RYG_PHY_ENTRY_ARG(entry);
  target_ = static_cast<int>(RYG_PHY_ENTRY_TARGET(entry));
  entries.push_back({*cycle_, kind, target_, arg});
  Die& die = (*dies_)[target_];

  // Bus cycles of a command the dies do not model stay in the PHY
  if (kind == RYG_PHY_CMD) {
    unmodelled_ = unmodelled_commands.count(static_cast<uint8_t>(arg)) != 0;
    unmodelled_target_ = target_;
  } else if ((kind != RYG_PHY_ADDR && kind != RYG_PHY_DIN) || target_ != unmodelled_target_) {
    unmodelled_ = false;
  }

  switch (kind) {
    case RYG_PHY_CMD:
      if (!unmodelled_) die.command(static_cast<uint8_t>(arg));
      break;
    case RYG_PHY_ADDR:
      if (!unmodelled_) die.address(static_cast<uint8_t>(arg));
      break;
    case RYG_PHY_DIN:
      if (!unmodelled_) die.data_in(static_cast<uint8_t>(arg));
      break;
    case RYG_PHY_DOUT: {
      beats_total_ = static_cast<int>(arg & 0xFFF);
      beat_index_ = 0;
      latency_left_ = dout_latency > 1 ? dout_latency - 1 : 0;
      state_ = State::kDout;
      die.begin_dout(beats_total_);
      PhyBurst burst;
      burst.target = target_;
      burst.entry = static_cast<int>(entries.size()) - 1;
      burst.beats_asked = beats_total_;
      burst.read = die.last_read();
      burst.status = die.output_status();
      burst.row = die.register_row();
      burst.column = die.output_column();
      bursts.push_back(burst);
      const int number = static_cast<int>(bursts.size()) - 1;
      if (number == delay_burst_ && delay_beat_ == 0) {
        latency_left_ = delay_cycles_ - 1;
        delay_start_cycle = *cycle_;
      }
      if (number == stall_part_burst_) {
        stall_burst_ = number;
        stall_beats_ = static_cast<int>(stall_part_ * beats_total_);
      }
      if (number == fault_part_burst_ &&
          (fault_part_kind_ != LengthFault::kEarly || beats_total_ > 1)) {
        fault_burst_ = number;
        fault_ = fault_part_kind_;
        fault_beat_ = 1 + static_cast<int>(fault_part_ * (beats_total_ - 1));
      }
      active_fault_ = number == fault_burst_ ? fault_ : LengthFault::kNone;
      break;
    }
    case RYG_PHY_WAIT:
      wait_left_ = static_cast<int>(arg);
      state_ = State::kWait;
      break;
    case RYG_PHY_WAIT_RB:
      state_ = State::kWaitRb;
      break;
    default:
      break;
  }

  // Count towards an armed refusal
  if (refuse_armed_ && !refusing_) {
    if (refuse_burst_ >= 0) {
      if (kind == RYG_PHY_DOUT && static_cast<int>(bursts.size()) - 1 == refuse_burst_) {
        refuse_burst_ = -1;
        if (refuse_left_ <= 0) start_refusal();
      }
    } else if (--refuse_left_ <= 0) {
      start_refusal();
    }
  }
}

void PhyModel::step(const PhyIn& in, bool in_reset) {
  // Entry stream rules
  if (in_reset && in.cmd_valid) error("phy_cmd_valid high in reset");
  if (in.flush && in.cmd_valid) error("phy_cmd_valid high in a flush cycle");
  if (last_valid_ && !last_transfer_ && !in_reset && !in.flush) {
    if (!in.cmd_valid) error(format("entry %06X withdrawn without a flush", last_entry_));
    else if (in.cmd_entry != last_entry_)
      error(format("entry changed from %06X to %06X before its transfer", last_entry_,
                   in.cmd_entry));
  }

  // Read data
  if (!in_reset && !in.data_ready) ++ready_low_cycles;
  if (beat_offered_) {
    if (in.data_ready) {
      beat_offered_ = false;
      if (trailing_left_ > 0) {
        --trailing_left_;
        ++stray_beats_sent;
      } else {
        PhyBurst& burst = bursts.back();
        if (burst.beats.empty()) burst.first_cycle = *cycle_;
        burst.beats.push_back(beat_data_);
        burst.last_cycle = *cycle_;
        ++beat_index_;
        if ((active_fault_ == LengthFault::kEarly && beat_index_ == fault_beat_) ||
            (active_fault_ == LengthFault::kLate && beat_index_ == beats_total_))
          burst.fault_cycle = *cycle_;
        if (beat_last_) {
          burst.complete = active_fault_ == LengthFault::kNone;
          state_ = State::kIdle;
        } else if (static_cast<int>(bursts.size()) - 1 == delay_burst_ && delay_beat_ > 0 &&
                   beat_index_ == delay_beat_ - 1) {
          // Counted down once more in this cycle
          latency_left_ = delay_cycles_;
          delay_start_cycle = *cycle_;
        }
      }
    } else if (!in_reset) {
      ++stall_cycles;
    }
  }

  // Flush, a single cycle outside reset
  if (in.flush && !in_reset) {
    if (last_flush_) error("phy_flush high for more than one cycle outside reset");
    flush_cycles.push_back(*cycle_);
  }
  last_flush_ = in.flush && !in_reset;
  if (in.flush) {
    if (state_ == State::kDout) {
      bursts.back().flushed = true;
      trailing_left_ = in_reset ? 0 : flush_trailing_beats;
    }
    if (in_reset) trailing_left_ = 0;
    if (trailing_left_ == 0) beat_offered_ = false;
    state_ = State::kIdle;
    wait_left_ = 0;
    for (int target = 0; target < kTargets; ++target) (*dies_)[target].flushed();
    refuse_armed_ = false;
    refusing_ = false;
    unmodelled_ = false;
  }

  // Entry transfer
  const bool transfer = in.cmd_valid && out_cmd_ready_ && !in.flush && !in_reset;
  if (in.cmd_valid && idle_refusal_ && !in.flush && !in_reset) refused_cycles.push_back(*cycle_);
  if (refusing_ && in.cmd_valid && !in.flush && !in_reset) refusal_cycles.push_back(*cycle_);
  if (refusing_ && refuse_limit_ > 0 && refusal_cycles.size() >= refuse_limit_) {
    refusing_ = false;
    refuse_armed_ = false;
  }
  if (state_ == State::kWait && wait_left_ > 0) --wait_left_;
  if (state_ == State::kDout && latency_left_ > 0) --latency_left_;
  if (transfer) accept(in.cmd_entry);

  last_valid_ = in.cmd_valid && !in_reset && !in.flush;
  last_transfer_ = transfer;
  last_entry_ = in.cmd_entry;
}

}  // namespace tb
