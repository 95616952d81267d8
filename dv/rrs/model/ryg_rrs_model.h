// ============================================================================
// ryg_rrs_model.h
// Transaction-level reference model of the read-retry sequencer
// ============================================================================

#ifndef RYG_RRS_MODEL_H
#define RYG_RRS_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace tb::rrs {

// ----------------------------------------------------------------------------
// Codes and sizes
// ----------------------------------------------------------------------------
enum Status : int {
  kStatusOk             = 0,
  kStatusInvalid        = 1,
  kStatusUncorrectable  = 2,
  kStatusSoftRange      = 3,
  kStatusAborted        = 4,
  kStatusPhyTimeout     = 5,
  kStatusPhyLength      = 6,
  kStatusStatusFail     = 7,
  kStatusDieTimeout     = 8,
  kStatusVerdictTimeout = 9
};

enum CellMode : int { kModeSlc = 0, kModeMlc = 1, kModeTlc = 2, kModeQlc = 3 };

constexpr int kDies          = 4;
constexpr int kLevelEntries  = 26;
constexpr int kModeLevels    = 15;
constexpr int kModes         = 4;
constexpr int kGroups        = 16;
constexpr int kPageTypes     = 16;
constexpr int kRetryStepsMax = 32;
constexpr int kLlrTables     = 4;
constexpr int kRegions       = 8;
constexpr int kTemplates     = 128;
constexpr int kSoftReads     = 7;
constexpr int kSoftCentre    = 3;
constexpr int kBeatCells     = 64;
constexpr int kBeatsMax      = 640;
constexpr int kChannelMax    = 15;
constexpr int kHardLimitMax  = 63;

// Soft read positions in the order they are read
constexpr std::array<int, kSoftReads> kSoftOrder = {3, 2, 4, 1, 5, 0, 6};

int mode_base(int mode);
int mode_levels(int mode);

// ----------------------------------------------------------------------------
// Register and table image
// ----------------------------------------------------------------------------
struct LevelEntry {
  int change_start = 0;
  int read_start   = 0;
  int encoding     = 0;
  int field_width  = 0;
  int bit_pos      = 0;
  int polarity     = 0;
  int const_bits   = 0;
  int min_offset   = 0;
  int max_offset   = 0;
};

struct PageType {
  int      mode       = 0;
  uint16_t level_mask = 0;
};

struct RrsConfigImage {
  // CFG
  int  die_last       = 0;
  bool history_enable = false;
  int  retry_steps    = 0;
  int  restore_modes  = 0;
  int  poll_start     = 0;

  // Timers
  uint32_t watchdog        = 0;
  uint32_t poll_delay      = 0;
  uint32_t poll_interval   = 0;
  uint32_t poll_limit      = 0;
  uint32_t verdict_timeout = 0;

  // STATUS_BITS and HARD_LLR
  int ready_mask = 0x40;
  int fail_mask  = 0x01;
  int hard_llr   = 0;

  // LLR tables
  std::array<int, kLlrTables> soft_step{};
  std::array<int, kLlrTables> scale{};
  std::array<std::array<int16_t, kRegions>, kLlrTables> llr_table{};

  // Per-group and per-page-type tables
  std::array<int, kGroups> history{};
  std::array<PageType, kPageTypes> page_type{};

  // Command tables, raw words in the RLS layout
  std::array<uint32_t, kLevelEntries> level_word0{};
  std::array<uint32_t, kLevelEntries> level_word1{};
  std::array<uint32_t, kModes> mode_word{};
  std::array<uint16_t, kTemplates> template_word{};

  // Level tables
  std::array<std::array<int8_t, kModeLevels>, kGroups> tracked{};
  std::array<std::array<int8_t, kModeLevels>, kRetryStepsMax> retry{};

  // Register write as the block decodes it, false where the address is not a
  // writable register or table
  bool apply_write(uint32_t address, uint32_t data);

  LevelEntry level(int entry) const;
  int read_start(int mode) const { return static_cast<int>(mode_word[mode] & 0x7f); }
  int dout_start(int mode) const { return static_cast<int>((mode_word[mode] >> 8) & 0x7f); }
};

// ----------------------------------------------------------------------------
// Host transactions
// ----------------------------------------------------------------------------
struct RrsRequest {
  uint8_t  tag         = 0;
  int      die         = 0;
  uint32_t row         = 0;
  uint32_t column      = 0;
  int      beats       = 0;
  int      page_type   = 0;
  int      group       = 0;
  int      llr_table   = 0;
  int      hard_limit  = 0;
  bool     soft_enable = false;
};

struct RrsCompletion {
  uint8_t  tag          = 0;
  int      status       = 0;
  int      attempts     = 0;
  int      step         = 0;
  bool     soft_started = false;
  uint16_t info         = 0;
};

bool operator==(const RrsCompletion& a, const RrsCompletion& b);
inline bool operator!=(const RrsCompletion& a, const RrsCompletion& b) { return !(a == b); }

// ----------------------------------------------------------------------------
// Pure functions
// ----------------------------------------------------------------------------
using ModeOffsets = std::array<int, kModeLevels>;
using BeatLlrs    = std::array<int, kBeatCells>;

bool descriptor_valid(const RrsConfigImage& cfg, const RrsRequest& req);

struct Latched {
  int  history_step = 0;
  int  soft_step    = 0;
  bool soft_range   = false;  // soft attempt would be out of range
};

Latched latch(const RrsConfigImage& cfg, const RrsRequest& req);

// Levels of the mode that a read writes: the masked ones and those that share
// a level-change template with a masked one
uint16_t written_levels(const RrsConfigImage& cfg, int mode, uint16_t level_mask);

// Offsets of every level of the mode, with soft_index -1 for a hard read
ModeOffsets read_offsets(const RrsConfigImage& cfg, int group, int mode, int step, int soft_index,
                         int soft_step);

int clamp_offset(int value, int low, int high);

// Soft state of one cell
struct SoftCell {
  int  centre = 0;
  int  delta  = 0;
  bool noisy  = false;
};

SoftCell soft_update(const SoftCell& cell, int soft_index, int bit);
SoftCell soft_combine(const std::array<int, kSoftReads>& bits_by_index);

int16_t saturating_negate(int16_t value);
int scale_llr(int value, int scale);

// Channel LLR that the centre bit is right, by delta + 3
std::array<int, kSoftReads> scaled_table(const RrsConfigImage& cfg, int table);

int soft_channel_llr(const std::array<int, kSoftReads>& scaled, const SoftCell& cell);
BeatLlrs hard_llrs(uint64_t raw, int hard_llr);

// Raw beats of the seven soft reads by soft index k
using SoftRaw = std::array<std::vector<uint64_t>, kSoftReads>;
std::vector<BeatLlrs> soft_llrs(const std::array<int, kSoftReads>& scaled, const SoftRaw& raw);

// ----------------------------------------------------------------------------
// Per-request predictor
// ----------------------------------------------------------------------------
struct ReadPrediction {
  bool        soft       = false;
  int         attempt    = 0;   // hard attempt index, or hard attempts before the soft one
  int         step       = 0;
  int         soft_index = -1;  // k of a soft read
  int         position   = 0;   // place of a soft read in the attempt, 0 to 6
  ModeOffsets offsets{};
  uint16_t    checked    = 0;   // masked levels below the mode's level count
  uint16_t    written    = 0;   // checked levels and those sharing their templates
};

struct HistoryWrite {
  bool valid = false;
  int  group = 0;
  int  step  = 0;
};

class RequestPredictor {
 public:
  enum class Phase { kRead, kDataOut, kVerdict, kDone };

  RequestPredictor() = default;
  RequestPredictor(const RrsConfigImage& cfg, const RrsRequest& req);

  const RrsRequest& request() const { return req_; }
  const Latched& latched() const { return latched_; }
  Phase phase() const { return phase_; }
  bool done() const { return phase_ == Phase::kDone; }
  const RrsCompletion& completion() const { return completion_; }

  // The read expected next, valid in Phase::kRead, with the level tables of
  // cfg as they stand when the read is picked
  ReadPrediction next_read(const RrsConfigImage& cfg) const;
  bool soft_due() const { return phase_ == Phase::kRead && next_.soft; }

  // The array read of next_read() was issued
  void read_issued();

  // The data-out of the last read returned raw, true when it is a delivery.
  // HARD_LLR and the LLR tables are taken from cfg.
  bool data_out(const RrsConfigImage& cfg, const std::vector<uint64_t>& raw);
  bool delivering() const;
  const std::vector<BeatLlrs>& delivery() const { return delivery_; }
  const SoftRaw& soft_raw() const { return soft_raw_; }

  // Verdict of the latest delivery
  void verdict(bool pass, uint16_t info);
  const HistoryWrite& history_write() const { return history_; }

  // Request ended by the block for a reason outside the attempt policy
  void end(int status);

  int attempts_started() const { return attempts_; }
  int last_step() const { return step_; }
  bool soft_started() const { return soft_started_; }
  uint16_t last_info() const { return info_; }

 private:
  void plan_hard(int attempt);
  void plan_soft(int position);
  void after_failure();
  void finish(int status);

  RrsConfigImage cfg_{};
  RrsRequest req_{};
  Latched latched_{};
  int mode_ = 0;
  uint16_t mask_ = 0;

  Phase phase_ = Phase::kDone;
  ReadPrediction next_{};
  int attempts_ = 0;
  int step_ = 0;
  bool soft_started_ = false;
  uint16_t info_ = 0;
  SoftRaw soft_raw_{};
  std::vector<BeatLlrs> delivery_;
  HistoryWrite history_{};
  RrsCompletion completion_{};
};

}  // namespace tb::rrs

#endif
