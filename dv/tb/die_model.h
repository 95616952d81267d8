// ============================================================================
// die_model.h
// NAND die behaviour and threshold-voltage populations
// ============================================================================

#ifndef DIE_MODEL_H
#define DIE_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <utility>
#include <vector>

#include "tb_log.h"
#include "tb_rng.h"
#include "vendor_profile.h"

namespace tb {

constexpr int kTargets = 4;
constexpr int kDiePageBeats = 2560;
constexpr int kDiePageCells = kDiePageBeats * 64;

// ----------------------------------------------------------------------------
// Cell populations
// ----------------------------------------------------------------------------
struct StateDist {
  double mean_mv;
  double sigma_mv;
  double weight;
  double retention_mv;
};

struct Population {
  std::vector<StateDist> states;
  std::vector<double> level_mv;
  double read_noise_mv = 0.0;

  static Population standard(int mode);
  // Every cell in the erased state, far below every level
  static Population erased(int mode);
};

// Conducting offsets of a scripted cell: inclusive runs, and offsets at which
// every second sense of the page inverts the result
struct CellScript {
  std::vector<std::pair<int, int>> runs;
  std::vector<int> flicker;
};

// ----------------------------------------------------------------------------
// Logs
// ----------------------------------------------------------------------------
struct ReadEvent {
  uint64_t cycle = 0;
  int target = 0;
  uint32_t row = 0;
  uint32_t column = 0;
  int level_index = 0;
  int offset = 0;
  // Applied offset of every level, and the sensed levels of a page type
  // (mode -1 for a read of the single sense level)
  std::array<int, 26> offsets{};
  int mode = -1;
  uint16_t level_mask = 0;
};

// Levels of a mode that an array read of a row senses. A cell reads the
// parity of the sensed levels below its threshold voltage, so one rule covers
// every page of a multi-level wordline.
struct PageSpec {
  int mode = 0;
  uint16_t level_mask = 0;
};

struct FeatureEvent {
  uint64_t cycle = 0;
  int target = 0;
  int level_index = 0;
  int offset = 0;
};

// ----------------------------------------------------------------------------
// One die
// ----------------------------------------------------------------------------
class Die {
 public:
  Die(int target, uint64_t seed, const uint64_t* cycle, ErrorLog* errors,
      std::vector<ReadEvent>* reads, std::vector<FeatureEvent>* features);

  void set_profile(const VendorProfile& profile) { profile_ = profile; }
  const VendorProfile& profile() const { return profile_; }
  void set_population(int mode, const Population& population);
  const Population& population(int mode) const { return population_[mode & 3]; }
  void set_sense_level(int level_index) { sense_level_ = level_index; }
  int sense_level() const { return sense_level_; }
  void script_cell(uint32_t row, uint32_t cell, const CellScript& script);
  // Holds the ready/busy line at busy; the die itself still takes commands
  void set_rb_stuck(bool stuck) { rb_stuck_ = stuck; }
  void forget_pages() { pages_.clear(); }

  // Page types by row; rows without one sense the single sense level
  void set_row_page(uint32_t row, const PageSpec& spec) { row_pages_[row] = spec; }
  // The next array reads end with the fail bit in the status byte
  void fail_next_reads(int reads) { fail_reads_ = reads; }
  // Off, a command cycle while busy is ignored without an error
  void set_busy_errors(bool on) { busy_errors_ = on; }
  uint64_t ignored_cycles() const { return ignored_cycles_; }
  uint64_t status_reads() const { return status_reads_; }
  bool busy() const { return busy_ != 0; }
  // The next DOUT returns the status byte
  bool output_status() const { return output_status_; }
  uint32_t register_row() const { return register_row_; }
  uint32_t output_column() const { return static_cast<uint32_t>(register_first_beat_) * 8; }
  // Bits of a page as written, before any sense noise or level offset
  std::vector<uint64_t> written_page(uint32_t row, int first_beat, int beats);

  // Bus cycles from the PHY
  void command(uint8_t byte);
  void address(uint8_t byte);
  void data_in(uint8_t byte);
  void flushed() { interrupted_ = true; }
  void begin_dout(int beats);
  uint64_t next_beat();

  void tick();
  bool ready() const { return busy_ == 0 && !rb_stuck_; }
  // Index in the read log of this die's latest page read, -1 before any
  int last_read() const { return last_read_; }

  // Views for tests
  int applied_offset(int level_index) const { return offset_[level_index]; }
  uint8_t cell_state(uint32_t row, uint32_t cell);
  float cell_vt(uint32_t row, uint32_t cell);
  // Class map words of a page read at a column, page_beats * 2 words
  std::vector<uint64_t> class_map(uint32_t row, uint32_t column, int level_in_mode,
                                  int page_beats);
  std::vector<uint64_t> sense_page(uint32_t row, int offset, int first_beat, int beats);

 private:
  struct Page {
    std::vector<float> vt;
    std::vector<uint8_t> state;
    std::map<uint32_t, CellScript> scripts;
    std::map<int, int> senses;
  };
  enum class Sequence {
    kIdle,
    kReadAddress,
    kReadReady,
    kFeatureAddress,
    kFeatureData,
    kStatusAddress,
    kColumnAddress
  };

  Page& page(uint32_t row);
  Page& page_of_mode(int mode, uint32_t row);
  int sense_mode() const;
  void busy_command(const char* what, uint8_t byte);
  void confirm_column();
  void set_feature_levels();
  uint64_t sense_levels(Page& page, int beat);
  void error(const std::string& message);
  uint64_t sense_beat(Page& page, int beat, double threshold_mv, int offset, int sense_number);

  int target_;
  uint64_t seed_;
  const uint64_t* cycle_;
  ErrorLog* errors_;
  std::vector<ReadEvent>* reads_;
  std::vector<FeatureEvent>* features_;
  VendorProfile profile_;
  std::array<Population, 4> population_;
  int sense_level_ = 0;
  std::array<int, 26> offset_{};
  Rng noise_;

  std::map<uint64_t, Page> pages_;
  Sequence sequence_ = Sequence::kIdle;
  bool interrupted_ = false;
  std::vector<uint8_t> bytes_;
  uint8_t feature_addr_ = 0;
  int busy_ = 0;
  bool rb_stuck_ = false;

  // Page register, sensed at the confirm command and streamed at DOUT
  bool register_valid_ = false;
  uint32_t register_row_ = 0;
  int register_first_beat_ = 0;
  int register_beat_ = 0;
  int register_offset_ = 0;
  double register_threshold_ = 0.0;
  int register_sense_ = 0;
  int last_read_ = -1;

  // Page-type reads, status and column data-out
  std::map<uint32_t, PageSpec> row_pages_;
  bool register_multi_ = false;
  PageSpec register_spec_;
  std::array<double, 15> register_levels_mv_{};
  uint64_t register_noise_seed_ = 0;
  uint64_t array_reads_ = 0;
  int fail_reads_ = 0;
  bool register_fail_ = false;
  bool busy_errors_ = true;
  uint64_t ignored_cycles_ = 0;
  uint64_t status_reads_ = 0;
  bool output_status_ = false;
};

class DieArray {
 public:
  DieArray(uint64_t seed, const uint64_t* cycle, ErrorLog* errors);

  Die& operator[](int target) { return *dies_[target & 3]; }
  void tick() {
    for (auto& die : dies_) die->tick();
  }
  void set_profile(const VendorProfile& profile) {
    for (auto& die : dies_) die->set_profile(profile);
  }

  std::vector<ReadEvent> reads;
  std::vector<FeatureEvent> features;

 private:
  std::vector<std::unique_ptr<Die>> dies_;
};

}  // namespace tb

#endif
