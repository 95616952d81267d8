// ============================================================================
// ryg_model.h
// Transaction-level reference model of the sweep engine
// ============================================================================

#ifndef RYG_MODEL_H
#define RYG_MODEL_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace ryg {

// ----------------------------------------------------------------------------
// Codes
// ----------------------------------------------------------------------------
enum Status : int {
  STATUS_OK                 = 0,
  STATUS_INVALID_DESCRIPTOR = 1,
  STATUS_ABORTED            = 2,
  STATUS_FLUSHED            = 3,
  STATUS_PHY_TIMEOUT        = 4,
  STATUS_PHY_LENGTH         = 5,
  STATUS_AXI_WRITE_ERROR    = 6,
  STATUS_AXI_READ_ERROR     = 7
};

enum Order : int {
  ORDER_ASCENDING  = 0,
  ORDER_DESCENDING = 1,
  ORDER_BISECTING  = 2
};

enum SetState : int {
  SET_FREE  = 0,
  SET_FILL  = 1,
  SET_DRAIN = 2,
  SET_HELD  = 3
};

enum CellClass : int {
  CLASS_A      = 0,
  CLASS_B      = 1,
  CLASS_OTHER  = 2
};

constexpr int      kBins             = 256;
constexpr int      kRegions          = 8;
constexpr int      kSoftLevels       = 7;
constexpr int      kWindowBeats      = 256;
constexpr int      kWindowCells      = kWindowBeats * 64;
constexpr int      kWindowDumpBeats  = 2560;
constexpr int      kBisectSlots      = 9;
constexpr int      kMaxPageBeats     = 2560;
constexpr uint32_t kBinMax           = 0xFFFFFFFFu;
constexpr int16_t  kLlrPositiveLimit = 32767;
constexpr int16_t  kLlrNegativeLimit = -32768;

// ----------------------------------------------------------------------------
// Descriptor and command tables
// ----------------------------------------------------------------------------
struct Descriptor {
  uint32_t job_id        = 0;
  uint32_t target        = 0;
  uint32_t mode          = 0;
  uint32_t level         = 0;
  uint32_t order         = 0;
  bool     window        = false;
  bool     read_records  = false;
  bool     hist_dump     = false;
  bool     classify      = false;
  bool     llr           = false;
  bool     hold          = false;
  uint32_t row           = 0;
  int      start         = 0;
  uint32_t column        = 0;
  uint32_t pages         = 0;
  uint32_t row_stride    = 0;
  uint32_t step          = 0;
  uint32_t page_beats    = 0;
  uint32_t levels        = 0;
  uint32_t repeat        = 0;
  uint32_t valley_width  = 0;
  uint32_t window_start  = 0;
  uint32_t soft_step     = 0;
  uint32_t bisect_target = 0;
  uint64_t result_base   = 0;
  uint64_t ref_base      = 0;
  uint32_t ref_stride    = 0;

  static Descriptor from_words(const uint32_t words[12]);
  void to_words(uint32_t words[12]) const;

  // Row of page p, modulo 2^24
  uint32_t page_row(uint32_t page) const;
};

struct LevelEntry {
  uint32_t change_start = 0;
  uint32_t read_start   = 0;
  uint32_t encoding     = 0;
  uint32_t field_width  = 0;
  uint32_t bit_pos      = 0;
  bool     polarity     = false;
  uint32_t const_bits   = 0;
  int      min_offset   = 0;
  int      max_offset   = 0;

  static LevelEntry from_words(uint32_t word0, uint32_t word1);
  void to_words(uint32_t& word0, uint32_t& word1) const;

  // DIN_OFFSET byte of an offset
  uint8_t encode_offset(int offset) const;
};

struct ModeEntry {
  uint32_t start_start = 0;
  uint32_t end_start   = 0;

  static ModeEntry from_word(uint32_t word);
  uint32_t to_word() const;
};

// Level-table index of a level of a mode, -1 when the level does not exist
int level_table_index(uint32_t mode, uint32_t level);

// Number of read levels of a cell mode (1, 3, 7 or 15)
int mode_level_count(uint32_t mode);

// ----------------------------------------------------------------------------
// Observations
// ----------------------------------------------------------------------------
// One read as the die applied and delivered it
struct ReadObs {
  int                   offset = 0;
  std::vector<uint64_t> beats;
};

// One page: its reads in time order and, with classify, the class map words
// as placed in host memory (page_beats * 2 words)
struct PageObs {
  std::vector<ReadObs>  reads;
  std::vector<uint64_t> class_map;
};

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
struct HistSet {
  uint32_t a[kBins]  = {};
  uint32_t b[kBins]  = {};
  uint32_t above_a   = 0;
  uint32_t above_b   = 0;
  bool     saturated = false;

  void clear();
};

struct ReadCounts {
  uint32_t page         = 0;
  uint32_t read         = 0;
  int      offset       = 0;
  uint32_t repeat_index = 0;
  uint32_t conducting   = 0;
  uint32_t flip_backs   = 0;
  uint32_t toggles      = 0;
  uint32_t binned_a     = 0;
  uint32_t binned_b     = 0;
  uint32_t binned_other = 0;
  uint32_t last_a       = 0;
  uint32_t last_b       = 0;
  uint32_t last_other   = 0;
  uint32_t above_a      = 0;
  uint32_t above_b      = 0;
  uint32_t above_other  = 0;
  int      bin_offset   = 0;   // offset that binned_x lands on
};

struct PageResult {
  uint32_t                index        = 0;
  uint32_t                row          = 0;
  uint32_t                reads        = 0;
  bool                    complete     = false;
  int                     bisect_level = 0;
  bool                    bisect_found = false;
  std::vector<ReadCounts> counts;
  std::vector<uint16_t>   window;   // kWindowCells records with window
};

struct LlrResult {
  bool     valid            = false;
  int      valley           = 0;
  int      valley_index     = 0;
  int      peak_a           = 0;
  int      peak_b           = 0;
  int      soft[kSoftLevels] = {};
  uint64_t sum_a[kRegions]  = {};
  uint64_t sum_b[kRegions]  = {};
  uint8_t  zero_a           = 0;
  uint8_t  zero_b           = 0;
  double   exact[kRegions]  = {};   // log2(SA / SB), 0 where a flag is set
  int16_t  value[kRegions]  = {};   // limit value where flagged, else rounded

  // True when an observed LLR is the limit value of a flagged region, or lies
  // within 1/16 of the exact ratio
  bool close(int region, int16_t observed) const;
};

// Valley, soft levels, region sums and LLRs of a histogram set
LlrResult llr_unit(const HistSet& hist, const std::vector<int>& visited_offsets,
                   uint32_t valley_width, uint32_t soft_step);

struct Completion {
  uint32_t job_id       = 0;
  int      status       = 0;
  int      set_index    = 0;
  bool     set_used     = false;
  bool     held         = false;
  bool     saturated    = false;
  int      valley       = 0;
  bool     valley_valid = false;
  int      bisect_level = 0;
  bool     bisect_found = false;
  uint32_t pages_done   = 0;

  void pack(uint32_t& lo, uint32_t& hi) const;
  static Completion unpack(uint32_t lo, uint32_t hi);
};

// LLR bit field of the job record, compared within 1/16
struct LlrField {
  uint64_t address = 0;
  int      lsb     = 0;
  int      region  = 0;
};

struct Expected {
  int                           status = STATUS_OK;
  std::vector<std::vector<int>> offsets;
  std::vector<PageResult>       pages;

  // Every word the job writes. With mem_complete clear (aborted jobs) the
  // words may or may not be written, but any word written must match.
  std::map<uint64_t, uint64_t>  mem;
  bool                          mem_complete = true;
  std::vector<LlrField>         llr_fields;

  LlrResult                     llr;
  HistSet                       hist;
  bool                          hist_known   = false;
  int                           set_index    = 0;
  bool                          set_used     = false;
  bool                          held         = false;
  bool                          saturated    = false;
  uint32_t                      pages_done   = 0;
  uint32_t                      reads_done   = 0;
  int                           bisect_level = 0;
  bool                          bisect_found = false;

  Completion                    completion;
  uint32_t                      comp_lo = 0;
  uint32_t                      comp_hi = 0;

  std::string                   mismatch;

  // Empty when an observed memory word matches, else a description
  std::string check_word(uint64_t address, uint64_t observed) const;
  // Empty when an observed LLR register value (LLR_0..7) matches
  std::string check_llr_register(int region, uint32_t observed) const;
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
class Model {
 public:
  Model();

  void reset();

  bool descriptor_valid(const Descriptor& desc, const LevelEntry& level) const;
  // Empty when valid, else the first check of the specification that fails
  std::string descriptor_error(const Descriptor& desc,
                               const LevelEntry& level) const;

  // Offsets of a histogram order, level 0 first
  static std::vector<int> level_offsets(const Descriptor& desc);

  // Next offset of a bisecting page given the offsets read so far and their
  // conducting counts (one entry per read); returns false when the page is
  // done
  static bool bisect_next(const Descriptor& desc, const LevelEntry& level,
                          const std::vector<int>& read_offsets,
                          const std::vector<uint32_t>& read_conducting,
                          int& next_offset);

  // Job that runs to the end with status OK. An invalid descriptor gives the
  // INVALID expectation.
  Expected run_job(const Descriptor& desc, const LevelEntry& level,
                   const std::vector<PageObs>& pages);

  // Job ended by PHY_TIMEOUT, PHY_LENGTH or AXI_READ_ERROR. The observations
  // hold only the reads that completed, and the last page may be partial.
  // AXI_WRITE_ERROR runs the whole job, as run_job does, under that status.
  // A job that failed before it could take a set, because none was FREE or
  // set_acquired is false, completes with no set.
  Expected run_job_failed(const Descriptor& desc, const LevelEntry& level,
                          const std::vector<PageObs>& pages, int status,
                          bool set_acquired = true);

  // Job that was running when ABORT was written. set_acquired tells whether
  // it had taken a set before the abort.
  Expected abort_job(const Descriptor& desc, const LevelEntry& level,
                     const std::vector<PageObs>& pages, bool set_acquired);

  // Job dropped from the queue by ABORT
  Expected flush_job(const Descriptor& desc) const;

  // Job rejected by the descriptor checks
  Expected invalid_job(const Descriptor& desc) const;

  // Histogram sets between jobs
  int  next_set() const;   // set the next histogram job takes, -1 when none
  void release_set(int set);
  int  set_state(int set) const;
  const HistSet& set_contents(int set) const;
  bool set_contents_known(int set) const;

  // Values of the LLR registers after the latest completed LLR run
  const LlrResult& llr_registers() const;

 private:
  Expected execute(const Descriptor& desc, const LevelEntry& level,
                   const std::vector<PageObs>& pages, int status,
                   bool set_acquired);

  int      set_state_[2];
  uint64_t fill_stamp_[2];
  uint64_t fill_count_;
  HistSet  set_hist_[2];
  bool     set_known_[2];
  LlrResult llr_registers_;
};

}  // namespace ryg

#endif
