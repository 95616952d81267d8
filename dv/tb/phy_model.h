// ============================================================================
// phy_model.h
// Digital NAND PHY model with command and read-data streams
// ============================================================================

#ifndef PHY_MODEL_H
#define PHY_MODEL_H

#include <cstdint>
#include <set>
#include <vector>

#include "die_model.h"
#include "tb_log.h"
#include "tb_rng.h"

namespace tb {

struct PhyIn {
  bool cmd_valid = false;
  uint32_t cmd_entry = 0;
  bool flush = false;
  bool data_ready = false;
};

struct PhyOut {
  bool cmd_ready = false;
  bool data_valid = false;
  uint64_t data = 0;
  bool data_last = false;
};

struct PhyEntry {
  uint64_t cycle = 0;
  int kind = 0;
  int target = 0;
  unsigned arg = 0;
};

struct PhyBurst {
  int target = 0;
  int entry = 0;          // index in the entry log
  int beats_asked = 0;
  int read = -1;          // index in the die read log
  std::vector<uint64_t> beats;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  uint64_t fault_cycle = 0;  // transfer of the beat that breaks the length rule
  bool complete = false;  // ended with its last beat
  bool flushed = false;
  bool status = false;    // a status read of the die
  uint32_t row = 0;       // page register of a data burst
  uint32_t column = 0;
};

enum class LengthFault { kNone, kEarly, kLate };

class PhyModel {
 public:
  PhyModel(uint64_t seed, DieArray* dies, const uint64_t* cycle, ErrorLog* errors);

  void drive(PhyOut& out);
  void step(const PhyIn& in, bool in_reset);

  // Options
  double gap_probability = 0.0;     // idle cycle between two beats
  int dout_latency = 1;             // cycles from DOUT accept to first beat
  int flush_trailing_beats = 0;     // beats sent on after a flush
  void inject_length_fault(int burst_number, LengthFault fault, int early_beat = 1) {
    fault_burst_ = burst_number;
    fault_ = fault;
    fault_beat_ = early_beat;
  }

  // Beats presented while no DOUT is outstanding
  void send_stray_beats(int beats) { trailing_left_ += beats; }

  // Burst burst_number stops after the given beats until a flush ends it
  void stall_burst(int burst_number, int beats) {
    stall_burst_ = burst_number;
    stall_beats_ = beats;
  }

  // As above, with the beat drawn as a fraction of the burst once its length
  // is known. An early last flag needs a burst of two beats or more.
  void stall_burst_part(int burst_number, double fraction) {
    stall_part_burst_ = burst_number;
    stall_part_ = fraction;
  }
  void inject_length_fault_part(int burst_number, LengthFault fault, double fraction) {
    fault_part_burst_ = burst_number;
    fault_part_kind_ = fault;
    fault_part_ = fraction;
  }

  // Every entry is refused once `accepted` more entries have been accepted
  // after the DOUT of burst_number, or from now with burst_number -1, until
  // the next flush. A flush or reset before that disarms it.
  void refuse_entries(int burst_number, int accepted);
  // As above, and the refusal ends after `cycles` cycles in which an entry
  // was presented and refused, so the next presented entry is accepted
  void refuse_entries_for(int burst_number, int accepted, int cycles);
  bool refusal_armed() const { return refuse_armed_; }
  bool refusing() const { return refusing_; }
  uint64_t refusal_start_cycle = 0;   // the refusal began after this cycle's transfer
  size_t refusal_start_entry = 0;     // entries logged when it began
  std::vector<uint64_t> refusal_cycles;  // presented and refused while it lasted

  // Chance that an idle PHY accepts an entry in a cycle, 1 accepts at once
  double cmd_ready_probability = 1.0;

  // The first beat of burst burst_number comes `cycles` cycles after its DOUT
  // transfer, and with delay_beat beat `beat` (from 1) comes `cycles` cycles
  // after the beat before it. One delay is armed at a time.
  void delay_first_beat(int burst_number, int cycles) { arm_delay(burst_number, 0, cycles); }
  void delay_beat(int burst_number, int beat, int cycles) { arm_delay(burst_number, beat, cycles); }
  uint64_t delay_start_cycle = 0;   // transfer that the latest delay counted from

  // Command bytes that no die model takes. Such a command and the ADDR and
  // DIN cycles after it on its target are logged and not passed to the die.
  std::set<uint8_t> unmodelled_commands;

  // Logs and figures
  std::vector<PhyEntry> entries;
  std::vector<PhyBurst> bursts;
  std::vector<uint64_t> flush_cycles;   // flush cycles outside reset
  // First flush cycle at or after cycle, 0 when none
  uint64_t first_flush_from(uint64_t cycle) const {
    for (uint64_t flush : flush_cycles)
      if (flush >= cycle) return flush;
    return 0;
  }
  size_t flushes_between(uint64_t first, uint64_t last) const {
    size_t count = 0;
    for (uint64_t flush : flush_cycles) count += flush >= first && flush <= last;
    return count;
  }
  uint64_t stall_cycles = 0;        // beat presented, data_ready low, outside reset
  uint64_t ready_low_cycles = 0;    // data_ready low outside reset
  uint64_t stray_beats_sent = 0;    // beats sent after a flush
  // Cycles in which an idle PHY refused a presented entry, in order
  std::vector<uint64_t> refused_cycles;
  bool busy() const { return state_ != State::kIdle || trailing_left_ > 0; }
  bool in_dout() const { return state_ == State::kDout; }
  int burst_beats_sent() const { return beat_index_; }

 private:
  enum class State { kIdle, kWait, kWaitRb, kDout };

  void error(const std::string& message);
  void check_entry(uint32_t entry);
  void accept(uint32_t entry);
  void prepare_beat();
  void start_refusal();
  void arm_delay(int burst_number, int beat, int cycles);

  Rng rng_;
  DieArray* dies_;
  const uint64_t* cycle_;
  ErrorLog* errors_;

  State state_ = State::kIdle;
  int target_ = 0;
  int wait_left_ = 0;
  int latency_left_ = 0;
  int beats_total_ = 0;
  int beat_index_ = 0;
  bool beat_ready_ = false;
  uint64_t beat_data_ = 0;
  bool beat_last_ = false;
  bool beat_offered_ = false;
  int trailing_left_ = 0;

  int fault_burst_ = -1;
  LengthFault fault_ = LengthFault::kNone;
  int fault_beat_ = 1;
  LengthFault active_fault_ = LengthFault::kNone;
  int stall_burst_ = -1;
  int stall_beats_ = 0;
  int stall_part_burst_ = -1;
  double stall_part_ = 0.0;
  int fault_part_burst_ = -1;
  LengthFault fault_part_kind_ = LengthFault::kNone;
  double fault_part_ = 0.0;
  bool refuse_armed_ = false;
  bool refusing_ = false;
  int refuse_burst_ = -1;
  int refuse_left_ = 0;
  size_t refuse_limit_ = 0;
  int delay_burst_ = -1;
  int delay_beat_ = 0;
  int delay_cycles_ = 0;
  bool unmodelled_ = false;
  int unmodelled_target_ = 0;

  bool last_flush_ = false;
  bool last_valid_ = false;
  bool last_transfer_ = false;
  uint32_t last_entry_ = 0;
  bool out_cmd_ready_ = false;
  bool idle_refusal_ = false;
};

}  // namespace tb

#endif
