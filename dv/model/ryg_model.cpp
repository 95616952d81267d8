// ============================================================================
// ryg_model.cpp
// Descriptors, sweeps, binning and result layout
// ============================================================================

#include "ryg_model.h"

#include <algorithm>
#include <cstdio>

namespace ryg {

namespace {

constexpr uint64_t kAddressMask   = (1ull << 48) - 1;
constexpr uint64_t kPageBlockBase = 0x1000;
constexpr uint64_t kHistDumpBase  = 0x0100;
constexpr uint64_t kWindowBytes   = 20480;
constexpr uint64_t kRecordBytes   = 64;

int sign_extend8(uint32_t value) {
  return static_cast<int8_t>(value & 0xFFu);
}

uint32_t code8(int offset) {
  return static_cast<uint32_t>(offset) & 0xFFu;
}

int popcount(uint64_t value) {
  return __builtin_popcountll(value);
}

std::string format(const char* pattern, long a, long b = 0, long c = 0, long d = 0) {
  char text[200];
  std::snprintf(text, sizeof text, pattern, a, b, c, d);
  return text;
}

void add_saturating(uint32_t& bin, uint32_t count, bool& saturated) {
  const uint64_t sum = static_cast<uint64_t>(bin) + count;
  if (sum > kBinMax) {
    bin = kBinMax;
    saturated = true;
  } else {
    bin = static_cast<uint32_t>(sum);
  }
}

// ----------------------------------------------------------------------------
// Bisecting walk of one page
// ----------------------------------------------------------------------------
class BisectWalk {
 public:
  BisectWalk(const Descriptor& desc, const LevelEntry& level)
      : step_(static_cast<int>(desc.step)),
        min_(level.min_offset),
        max_(level.max_offset),
        target_(static_cast<uint64_t>(desc.bisect_target) * desc.repeat),
        current_(desc.start) {}

  int current() const { return current_; }
  bool done() const { return done_; }
  int levels() const { return levels_; }
  bool found() const { return found_; }
  int result() const { return found_ ? best_ : 0; }

  // Conducting count of one level summed over its repeats
  void visit(uint64_t conducting_sum) {
    ++levels_;
    const bool reached = conducting_sum >= target_;
    if (reached && (!found_ || current_ < best_)) {
      best_ = current_;
      found_ = true;
    }
    if (last_move_ == 1) {
      done_ = true;
      return;
    }

    const int move = last_move_ == 0 ? step_ : last_move_ / 2;
    int next = reached ? current_ - move : current_ + move;
    next = std::max(min_, std::min(max_, next));
    last_move_ = move;
    current_ = next;
  }

 private:
  int      step_;
  int      min_;
  int      max_;
  uint64_t target_;
  int      current_;
  int      last_move_ = 0;
  int      levels_    = 0;
  bool     done_      = false;
  bool     found_     = false;
  int      best_      = 0;
};

// ----------------------------------------------------------------------------
// Page state of the delta engine, one word per beat
// ----------------------------------------------------------------------------
struct PageState {
  std::vector<uint64_t> class_a;
  std::vector<uint64_t> class_b;
  std::vector<uint64_t> class_other;
  std::vector<uint64_t> binned;      // ascending: conducted, descending: run started
  std::vector<uint64_t> ended;       // descending: run ended and binned
  std::vector<uint64_t> level_or;    // conducting in some repeat of the level
  std::vector<uint64_t> previous;    // conduction of the previous read
  std::vector<uint64_t> ever;
  std::vector<uint64_t> noisy;       // flipped back or toggled
  std::vector<int>      lowest;      // window cells

  explicit PageState(uint32_t beats)
      : class_a(beats, ~0ull), class_b(beats, 0), class_other(beats, 0), binned(beats, 0),
        ended(beats, 0), level_or(beats, 0), previous(beats, 0), ever(beats, 0),
        noisy(beats, 0) {}
};

void load_class_map(PageState& state, const std::vector<uint64_t>& map, uint32_t beats) {
  for (uint32_t beat = 0; beat < beats; ++beat) {
    uint64_t a = 0;
    uint64_t b = 0;
    uint64_t other = 0;
    for (int cell = 0; cell < 64; ++cell) {
      const uint64_t word = map[2 * beat + cell / 32];
      const unsigned value = (word >> (2 * (cell % 32))) & 3u;
      const uint64_t bit = 1ull << cell;
      if (value == CLASS_A) {
        a |= bit;
      } else if (value == CLASS_B) {
        b |= bit;
      } else {
        other |= bit;
      }
    }
    state.class_a[beat] = a;
    state.class_b[beat] = b;
    state.class_other[beat] = other;
  }
}

struct ClassCounts {
  uint32_t a     = 0;
  uint32_t b     = 0;
  uint32_t other = 0;
};

void count_classes(const PageState& state, uint32_t beat, uint64_t cells, ClassCounts& counts) {
  if (cells == 0) return;
  counts.a += popcount(cells & state.class_a[beat]);
  counts.b += popcount(cells & state.class_b[beat]);
  counts.other += popcount(cells & state.class_other[beat]);
}

// ----------------------------------------------------------------------------
// Memory writer
// ----------------------------------------------------------------------------
class Memory {
 public:
  explicit Memory(Expected& expected) : expected_(expected) {}

  void put(uint64_t address, uint64_t value) {
    expected_.mem[address & kAddressMask] = value;
  }

  void put_record(uint64_t address, const uint64_t (&beats)[8]) {
    for (int beat = 0; beat < 8; ++beat) put(address + 8 * beat, beats[beat]);
  }

 private:
  Expected& expected_;
};

}  // namespace

// ----------------------------------------------------------------------------
// Descriptor and tables
// ----------------------------------------------------------------------------
Descriptor Descriptor::from_words(const uint32_t words[12]) {
  Descriptor desc;
  desc.job_id = words[0] & 0xFFFFu;
  desc.target = (words[0] >> 16) & 3u;
  desc.mode = (words[0] >> 18) & 3u;
  desc.level = (words[0] >> 20) & 0xFu;
  desc.order = (words[0] >> 24) & 3u;
  desc.window = (words[0] >> 26) & 1u;
  desc.read_records = (words[0] >> 27) & 1u;
  desc.hist_dump = (words[0] >> 28) & 1u;
  desc.classify = (words[0] >> 29) & 1u;
  desc.llr = (words[0] >> 30) & 1u;
  desc.hold = (words[0] >> 31) & 1u;
  desc.row = words[1] & 0xFFFFFFu;
  desc.start = sign_extend8(words[1] >> 24);
  desc.column = words[2] & 0xFFFFu;
  desc.pages = (words[2] >> 16) & 0xFFFFu;
  desc.row_stride = words[3] & 0xFFFFFFu;
  desc.step = (words[3] >> 24) & 0xFFu;
  desc.page_beats = words[4] & 0xFFFu;
  desc.levels = (words[4] >> 12) & 0x1FFu;
  desc.repeat = (words[4] >> 21) & 0x1Fu;
  desc.valley_width = (words[4] >> 26) & 3u;
  desc.window_start = words[5] & 0xFFFu;
  desc.soft_step = (words[5] >> 12) & 0xFFu;
  desc.bisect_target = words[6] & 0x3FFFFu;
  desc.result_base = words[7] | (static_cast<uint64_t>(words[8] & 0xFFFFu) << 32);
  desc.ref_base = words[9] | (static_cast<uint64_t>(words[10] & 0xFFFFu) << 32);
  desc.ref_stride = words[11];
  return desc;
}

void Descriptor::to_words(uint32_t words[12]) const {
  words[0] = (job_id & 0xFFFFu) | ((target & 3u) << 16) | ((mode & 3u) << 18) |
             ((level & 0xFu) << 20) | ((order & 3u) << 24) | (uint32_t(window) << 26) |
             (uint32_t(read_records) << 27) | (uint32_t(hist_dump) << 28) |
             (uint32_t(classify) << 29) | (uint32_t(llr) << 30) | (uint32_t(hold) << 31);
  words[1] = (row & 0xFFFFFFu) | (code8(start) << 24);
  words[2] = (column & 0xFFFFu) | ((pages & 0xFFFFu) << 16);
  words[3] = (row_stride & 0xFFFFFFu) | ((step & 0xFFu) << 24);
  words[4] = (page_beats & 0xFFFu) | ((levels & 0x1FFu) << 12) | ((repeat & 0x1Fu) << 21) |
             ((valley_width & 3u) << 26);
  words[5] = (window_start & 0xFFFu) | ((soft_step & 0xFFu) << 12);
  words[6] = bisect_target & 0x3FFFFu;
  words[7] = static_cast<uint32_t>(result_base);
  words[8] = static_cast<uint32_t>(result_base >> 32) & 0xFFFFu;
  words[9] = static_cast<uint32_t>(ref_base);
  words[10] = static_cast<uint32_t>(ref_base >> 32) & 0xFFFFu;
  words[11] = ref_stride;
}

uint32_t Descriptor::page_row(uint32_t page) const {
  return static_cast<uint32_t>((row + static_cast<uint64_t>(page) * row_stride) & 0xFFFFFFu);
}

LevelEntry LevelEntry::from_words(uint32_t word0, uint32_t word1) {
  LevelEntry entry;
  entry.change_start = word0 & 0x7Fu;
  entry.read_start = (word0 >> 8) & 0x7Fu;
  entry.encoding = (word0 >> 16) & 3u;
  entry.field_width = (word0 >> 20) & 0xFu;
  entry.bit_pos = (word0 >> 24) & 7u;
  entry.polarity = (word0 >> 31) & 1u;
  entry.const_bits = word1 & 0xFFu;
  entry.min_offset = sign_extend8(word1 >> 8);
  entry.max_offset = sign_extend8(word1 >> 16);
  return entry;
}

void LevelEntry::to_words(uint32_t& word0, uint32_t& word1) const {
  word0 = (change_start & 0x7Fu) | ((read_start & 0x7Fu) << 8) | ((encoding & 3u) << 16) |
          ((field_width & 0xFu) << 20) | ((bit_pos & 7u) << 24) | (uint32_t(polarity) << 31);
  word1 = (const_bits & 0xFFu) | (code8(min_offset) << 8) | (code8(max_offset) << 16);
}

uint8_t LevelEntry::encode_offset(int offset) const {
  const uint32_t width = field_width;
  const uint32_t field_mask = width >= 32 ? ~0u : (1u << width) - 1u;
  const uint32_t mask = (field_mask << bit_pos) & 0xFFu;
  uint32_t field = 0;
  if (encoding == 1 && width > 0) {
    const uint32_t magnitude = static_cast<uint32_t>(offset < 0 ? -offset : offset);
    field = (offset < 0 ? 1u << (width - 1) : 0u) | (magnitude & ((1u << (width - 1)) - 1u));
  } else if (encoding == 2 && width > 0) {
    field = static_cast<uint32_t>(offset + (1 << (width - 1))) & field_mask;
  } else {
    field = static_cast<uint32_t>(offset) & field_mask;
  }
  return static_cast<uint8_t>((const_bits & ~mask) | ((field << bit_pos) & mask));
}

ModeEntry ModeEntry::from_word(uint32_t word) {
  ModeEntry entry;
  entry.start_start = word & 0x7Fu;
  entry.end_start = (word >> 8) & 0x7Fu;
  return entry;
}

uint32_t ModeEntry::to_word() const {
  return (start_start & 0x7Fu) | ((end_start & 0x7Fu) << 8);
}

int mode_level_count(uint32_t mode) {
  static const int counts[4] = {1, 3, 7, 15};
  return counts[mode & 3u];
}

int level_table_index(uint32_t mode, uint32_t level) {
  static const int bases[4] = {0, 1, 4, 11};
  if (mode > 3 || static_cast<int>(level) >= mode_level_count(mode)) return -1;
  return bases[mode] + static_cast<int>(level);
}

void HistSet::clear() {
  *this = HistSet();
}

// ----------------------------------------------------------------------------
// Model state
// ----------------------------------------------------------------------------
Model::Model() {
  reset();
}

void Model::reset() {
  for (int set = 0; set < 2; ++set) {
    set_state_[set] = SET_FREE;
    fill_stamp_[set] = 0;
    set_hist_[set].clear();
    set_known_[set] = false;
  }
  fill_count_ = 0;
  llr_registers_ = LlrResult();
}

int Model::next_set() const {
  int chosen = -1;
  for (int set = 0; set < 2; ++set) {
    if (set_state_[set] != SET_FREE) continue;
    if (chosen < 0 || fill_stamp_[set] < fill_stamp_[chosen]) chosen = set;
  }
  return chosen;
}

void Model::release_set(int set) {
  if (set >= 0 && set < 2 && set_state_[set] == SET_HELD) set_state_[set] = SET_FREE;
}

int Model::set_state(int set) const {
  return set_state_[set & 1];
}

const HistSet& Model::set_contents(int set) const {
  return set_hist_[set & 1];
}

bool Model::set_contents_known(int set) const {
  return set_known_[set & 1];
}

const LlrResult& Model::llr_registers() const {
  return llr_registers_;
}

// ----------------------------------------------------------------------------
// Descriptor checks
// ----------------------------------------------------------------------------
bool Model::descriptor_valid(const Descriptor& desc, const LevelEntry& level) const {
  return descriptor_error(desc, level).empty();
}

std::string Model::descriptor_error(const Descriptor& desc, const LevelEntry& level) const {
  if (static_cast<int>(desc.level) >= mode_level_count(desc.mode)) {
    return "level not below the level count of the mode";
  }
  if (desc.order == 3) return "reserved order";
  if (desc.pages == 0 || desc.page_beats == 0 || desc.levels == 0 || desc.repeat == 0 ||
      desc.step == 0) {
    return "zero pages, page_beats, levels, repeat or step";
  }
  if (desc.page_beats > static_cast<uint32_t>(kMaxPageBeats)) return "page_beats above 2560";
  if (desc.levels > 256) return "levels above 256";
  if (desc.repeat > 16) return "repeat above 16";

  const int low = std::max(level.min_offset, -128);
  const int high = std::min(level.max_offset, 127);
  if (desc.order != ORDER_BISECTING) {
    const long span = static_cast<long>(desc.levels - 1) * desc.step;
    const long last = desc.order == ORDER_ASCENDING ? desc.start + span : desc.start - span;
    if (desc.start < low || desc.start > high || last < low || last > high) {
      return "visited offset outside the level's range";
    }
  } else if (desc.start < level.min_offset || desc.start > level.max_offset) {
    return "bisecting start outside the level's range";
  }

  if (desc.window && desc.window_start + 256 > desc.page_beats) {
    return "window runs past the page";
  }
  if (desc.llr && !desc.classify) return "llr without classify";
  if (desc.order == ORDER_BISECTING &&
      (desc.window || desc.hist_dump || desc.classify || desc.llr || desc.hold)) {
    return "bisecting job with a histogram option";
  }
  if ((desc.result_base & 7u) != 0) return "result_base not aligned";
  if (desc.classify && ((desc.ref_base & 7u) != 0 || (desc.ref_stride & 7u) != 0)) {
    return "ref_base or ref_stride not aligned";
  }
  return std::string();
}

std::vector<int> Model::level_offsets(const Descriptor& desc) {
  std::vector<int> offsets;
  if (desc.order == ORDER_BISECTING) return offsets;
  const int sign = desc.order == ORDER_DESCENDING ? -1 : 1;
  for (uint32_t i = 0; i < desc.levels; ++i) {
    offsets.push_back(desc.start + sign * static_cast<int>(i * desc.step));
  }
  return offsets;
}

bool Model::bisect_next(const Descriptor& desc, const LevelEntry& level,
                        const std::vector<int>& /* read_offsets */,
                        const std::vector<uint32_t>& read_conducting, int& next_offset) {
  BisectWalk walk(desc, level);
  const size_t repeat = std::max<uint32_t>(desc.repeat, 1);
  const size_t full_levels = read_conducting.size() / repeat;
  for (size_t visited = 0; visited < full_levels && !walk.done(); ++visited) {
    uint64_t sum = 0;
    for (size_t r = 0; r < repeat; ++r) sum += read_conducting[visited * repeat + r];
    walk.visit(sum);
  }
  next_offset = walk.current();
  return !walk.done();
}

// ----------------------------------------------------------------------------
// Job entry points
// ----------------------------------------------------------------------------
namespace {

enum Ending { ENDING_FULL, ENDING_FAILED, ENDING_ABORTED };

struct JobContext {
  const Descriptor&       desc;
  const LevelEntry&       level;
  std::vector<int>        offsets;
  HistSet*                hist;
  Expected&               expected;
};

// Runs the observed reads of one page. Returns false on a mismatch.
bool run_page(JobContext& job, const PageObs& obs, uint32_t page, PageResult& result,
              std::vector<int>& expected_offsets) {
  const Descriptor& desc = job.desc;
  const uint32_t beats = desc.page_beats;
  const uint32_t repeat = desc.repeat;
  const bool bisecting = desc.order == ORDER_BISECTING;
  const bool descending = desc.order == ORDER_DESCENDING;
  const uint64_t invert = job.level.polarity ? ~0ull : 0ull;
  std::string& mismatch = job.expected.mismatch;

  result.index = page;
  result.row = desc.page_row(page);

  PageState state(beats);
  if (desc.classify) {
    if (obs.class_map.size() != static_cast<size_t>(beats) * 2) {
      mismatch = format("page %ld: class map of %ld words, expected %ld", page,
                        static_cast<long>(obs.class_map.size()), 2L * beats);
      return false;
    }
    load_class_map(state, obs.class_map, beats);
  }
  if (desc.window) state.lowest.assign(kWindowCells, 127);

  // Read schedule
  const uint32_t levels = desc.levels;
  uint32_t total_reads = bisecting ? kBisectSlots * repeat : levels * repeat;
  if (!bisecting) {
    for (uint32_t n = 0; n < total_reads; ++n) expected_offsets.push_back(job.offsets[n / repeat]);
  }
  BisectWalk walk(desc, job.level);
  uint64_t level_sum = 0;

  for (size_t n = 0; n < obs.reads.size(); ++n) {
    const ReadObs& read = obs.reads[n];
    const uint32_t level_index = static_cast<uint32_t>(n / repeat);
    const uint32_t repeat_index = static_cast<uint32_t>(n % repeat);

    if (bisecting) {
      if (walk.done()) {
        mismatch = format("page %ld: read %ld after the bisecting search ended", page,
                          static_cast<long>(n));
        return false;
      }
      expected_offsets.push_back(walk.current());
    } else if (n >= total_reads) {
      mismatch = format("page %ld: read %ld beyond the %ld reads of the page", page,
                        static_cast<long>(n), total_reads);
      return false;
    }
    const int offset = expected_offsets[n];
    if (read.offset != offset) {
      mismatch = format("page %ld read %ld: offset %ld, expected %ld", page,
                        static_cast<long>(n), read.offset, offset);
      return false;
    }
    if (read.beats.size() != beats) {
      mismatch = format("page %ld read %ld: %ld beats, expected %ld", page,
                        static_cast<long>(n), static_cast<long>(read.beats.size()), beats);
      return false;
    }

    const bool last_repeat = repeat_index + 1 == repeat;
    const bool last_read = !bisecting && level_index + 1 == levels && last_repeat;
    const bool first_of_level = repeat_index == 0;

    ReadCounts counts;
    counts.page = page;
    counts.read = static_cast<uint32_t>(n);
    counts.offset = offset;
    counts.repeat_index = repeat_index;
    counts.bin_offset = offset;
    if (descending && level_index > 0) counts.bin_offset = job.offsets[level_index - 1];
    ClassCounts binned;
    ClassCounts last;
    ClassCounts above;

    // Cells of every beat
    for (uint32_t beat = 0; beat < beats; ++beat) {
      const uint64_t conduct = read.beats[beat] ^ invert;
      const uint64_t previous = state.previous[beat];
      counts.conducting += popcount(conduct);

      if (first_of_level && level_index > 0 && !bisecting) {
        const uint64_t flips = descending ? (~previous & conduct) : (previous & ~conduct);
        counts.flip_backs += popcount(flips);
        state.noisy[beat] |= flips;
      }
      if (!first_of_level) {
        const uint64_t toggles = conduct ^ previous;
        counts.toggles += popcount(toggles);
        state.noisy[beat] |= toggles;
      }
      state.level_or[beat] = first_of_level ? conduct : (state.level_or[beat] | conduct);
      state.previous[beat] = conduct;
      state.ever[beat] |= conduct;

      if (!bisecting && !descending) {
        const uint64_t fresh = conduct & ~state.binned[beat];
        count_classes(state, beat, fresh, binned);
        state.binned[beat] |= conduct;
        if (last_read) count_classes(state, beat, ~state.binned[beat], above);
      } else if (descending && last_repeat) {
        const uint64_t level_cells = state.level_or[beat];
        if (level_index > 0) {
          const uint64_t run_end = state.binned[beat] & ~state.ended[beat] & ~level_cells;
          count_classes(state, beat, run_end, binned);
          state.ended[beat] |= run_end;
        }
        state.binned[beat] |= level_cells;
        if (last_read) {
          count_classes(state, beat, state.binned[beat] & ~state.ended[beat], last);
          count_classes(state, beat, ~state.binned[beat], above);
        }
      }

      if (desc.window && beat >= desc.window_start && beat < desc.window_start + kWindowBeats) {
        uint64_t cells = conduct;
        const uint32_t base = (beat - desc.window_start) * 64;
        while (cells != 0) {
          const int cell = __builtin_ctzll(cells);
          cells &= cells - 1;
          int& lowest = state.lowest[base + cell];
          if (offset < lowest) lowest = offset;
        }
      }
    }

    counts.binned_a = binned.a;
    counts.binned_b = binned.b;
    counts.binned_other = binned.other;
    counts.last_a = last.a;
    counts.last_b = last.b;
    counts.last_other = last.other;
    counts.above_a = above.a;
    counts.above_b = above.b;
    counts.above_other = above.other;
    result.counts.push_back(counts);
    job.expected.reads_done++;

    // Histogram update
    if (job.hist != nullptr) {
      HistSet& hist = *job.hist;
      const int bin = counts.bin_offset + 128;
      add_saturating(hist.a[bin], counts.binned_a, hist.saturated);
      add_saturating(hist.b[bin], counts.binned_b, hist.saturated);
      const int last_bin = job.offsets[levels - 1] + 128;
      add_saturating(hist.a[last_bin], counts.last_a, hist.saturated);
      add_saturating(hist.b[last_bin], counts.last_b, hist.saturated);
      add_saturating(hist.above_a, counts.above_a, hist.saturated);
      add_saturating(hist.above_b, counts.above_b, hist.saturated);
    }

    if (bisecting) {
      level_sum += counts.conducting;
      if (last_repeat) {
        walk.visit(level_sum);
        level_sum = 0;
      }
    }
  }

  // Page end
  result.reads = static_cast<uint32_t>(obs.reads.size());
  if (bisecting) {
    result.complete = walk.done();
    if (!walk.done()) {
      if (obs.reads.size() % repeat == 0) expected_offsets.push_back(walk.current());
      else expected_offsets.push_back(expected_offsets.back());
    }
    result.bisect_level = walk.result();
    result.bisect_found = walk.found();
  } else {
    result.complete = obs.reads.size() == total_reads;
  }

  if (desc.window) {
    result.window.assign(kWindowCells, 0);
    for (int cell = 0; cell < kWindowCells; ++cell) {
      const uint32_t beat = desc.window_start + cell / 64;
      const uint64_t bit = 1ull << (cell % 64);
      uint16_t record = 0;
      if (state.ever[beat] & bit) record = static_cast<uint16_t>(0x100u | code8(state.lowest[cell]));
      if (state.noisy[beat] & bit) record |= 0x200u;
      result.window[cell] = record;
    }
  }
  return true;
}

}  // namespace

Expected Model::invalid_job(const Descriptor& desc) const {
  Expected expected;
  expected.status = STATUS_INVALID_DESCRIPTOR;
  expected.completion.job_id = desc.job_id & 0xFFFFu;
  expected.completion.status = STATUS_INVALID_DESCRIPTOR;
  expected.completion.pack(expected.comp_lo, expected.comp_hi);
  return expected;
}

Expected Model::flush_job(const Descriptor& desc) const {
  Expected expected;
  expected.status = STATUS_FLUSHED;
  expected.completion.job_id = desc.job_id & 0xFFFFu;
  expected.completion.status = STATUS_FLUSHED;
  expected.completion.pack(expected.comp_lo, expected.comp_hi);
  return expected;
}

Expected Model::run_job(const Descriptor& desc, const LevelEntry& level,
                        const std::vector<PageObs>& pages) {
  return execute(desc, level, pages, STATUS_OK, true);
}

Expected Model::run_job_failed(const Descriptor& desc, const LevelEntry& level,
                               const std::vector<PageObs>& pages, int status,
                               bool set_acquired) {
  return execute(desc, level, pages, status, set_acquired);
}

Expected Model::abort_job(const Descriptor& desc, const LevelEntry& level,
                          const std::vector<PageObs>& pages, bool set_acquired) {
  return execute(desc, level, pages, STATUS_ABORTED, set_acquired);
}

Expected Model::execute(const Descriptor& desc, const LevelEntry& level,
                        const std::vector<PageObs>& pages, int status, bool set_acquired) {
  if (!descriptor_valid(desc, level)) return invalid_job(desc);

  Ending ending = ENDING_FULL;
  if (status == STATUS_ABORTED) {
    ending = ENDING_ABORTED;
  } else if (status == STATUS_PHY_TIMEOUT || status == STATUS_PHY_LENGTH ||
             status == STATUS_AXI_READ_ERROR) {
    ending = ENDING_FAILED;
  }

  Expected expected;
  expected.status = status;
  const bool bisecting = desc.order == ORDER_BISECTING;

  // Set acquisition
  HistSet hist;
  if (!bisecting && set_acquired) {
    const int set = next_set();
    if (set < 0 && ending == ENDING_FAILED && pages.empty()) {
      // Failed while waiting for a set
    } else if (set < 0) {
      expected.mismatch = "histogram job started with no FREE set";
    } else {
      expected.set_used = true;
      expected.set_index = set;
      fill_stamp_[set] = ++fill_count_;
    }
  }

  // Pages
  JobContext job{desc, level, Model::level_offsets(desc), expected.set_used ? &hist : nullptr,
                 expected};
  if (ending == ENDING_FULL && pages.size() != desc.pages && expected.mismatch.empty()) {
    expected.mismatch = format("%ld pages observed, expected %ld",
                               static_cast<long>(pages.size()), desc.pages);
  }
  if (pages.size() > desc.pages && expected.mismatch.empty()) {
    expected.mismatch = format("%ld pages observed, the job has %ld",
                               static_cast<long>(pages.size()), desc.pages);
  }
  const size_t page_count = std::min<size_t>(pages.size(), desc.pages);
  for (size_t page = 0; page < page_count && expected.mismatch.empty(); ++page) {
    PageResult result;
    std::vector<int> offsets;
    const bool clean = run_page(job, pages[page], static_cast<uint32_t>(page), result, offsets);
    expected.offsets.push_back(offsets);
    expected.pages.push_back(result);
    if (!clean) break;
    if (!result.complete && (ending == ENDING_FULL || page + 1 != pages.size())) {
      expected.mismatch = format("page %ld ended after %ld reads", static_cast<long>(page),
                                 result.reads);
      break;
    }
  }
  if (!bisecting) {
    const std::vector<int> full = Model::level_offsets(desc);
    while (expected.offsets.size() < page_count) {
      std::vector<int> offsets;
      for (int offset : full) offsets.insert(offsets.end(), desc.repeat, offset);
      expected.offsets.push_back(offsets);
    }
  }

  // Job results
  for (const PageResult& result : expected.pages) {
    if (!result.complete) continue;
    expected.pages_done++;
    expected.bisect_level = result.bisect_level;
    expected.bisect_found = result.bisect_found;
  }
  expected.saturated = expected.set_used && hist.saturated;
  expected.held = expected.set_used && desc.hold;

  const bool finished = ending != ENDING_FAILED && ending != ENDING_ABORTED;
  if (finished && desc.llr && expected.set_used && expected.mismatch.empty()) {
    std::vector<int> visited = Model::level_offsets(desc);
    expected.llr = llr_unit(hist, visited, desc.valley_width, desc.soft_step);
    llr_registers_ = expected.llr;
  }

  // Set release
  if (expected.set_used) {
    const int set = expected.set_index;
    set_state_[set] = desc.hold ? SET_HELD : SET_FREE;
    set_hist_[set] = hist;
    set_known_[set] = ending != ENDING_ABORTED;
    expected.hist = hist;
    expected.hist_known = ending != ENDING_ABORTED;
  }

  // Results in host memory
  Memory memory(expected);
  const uint64_t base = desc.result_base;
  const uint64_t window_bytes = desc.window ? kWindowBytes : 0;
  const uint32_t slots = bisecting ? kBisectSlots : desc.levels;
  const uint64_t record_bytes =
      desc.read_records ? kRecordBytes * (1 + static_cast<uint64_t>(slots) * desc.repeat) : 0;
  const uint64_t block_bytes = window_bytes + record_bytes;

  for (const PageResult& result : expected.pages) {
    const uint64_t block = base + kPageBlockBase + result.index * block_bytes;
    if (desc.window && result.complete) {
      for (int word = 0; word < kWindowBeats; ++word) {
        uint64_t beats[10] = {};
        for (int cell = 0; cell < 64; ++cell) {
          const uint64_t record = result.window[word * 64 + cell];
          const int bit = 10 * cell;
          beats[bit / 64] |= record << (bit % 64);
          if (bit % 64 > 54) beats[bit / 64 + 1] |= record >> (64 - bit % 64);
        }
        for (int k = 0; k < 10; ++k) memory.put(block + 8 * (10 * word + k), beats[k]);
      }
    }
    if (!desc.read_records) continue;

    if (result.complete) {
      uint64_t record[8] = {};
      record[0] = result.index | (static_cast<uint64_t>(result.reads & 0x1FFFu) << 16) |
                  (static_cast<uint64_t>(result.row) << 32);
      record[1] = code8(result.bisect_level) | (uint64_t(result.bisect_found) << 8);
      memory.put_record(block + window_bytes, record);
    }
    for (const ReadCounts& counts : result.counts) {
      uint64_t record[8] = {};
      record[0] = counts.page | (static_cast<uint64_t>(counts.read & 0x1FFFu) << 16) |
                  (static_cast<uint64_t>(code8(counts.offset)) << 32) |
                  (static_cast<uint64_t>(counts.repeat_index & 0xFu) << 40);
      record[1] = counts.conducting | (static_cast<uint64_t>(counts.flip_backs) << 32);
      record[2] = counts.toggles;
      record[3] = counts.binned_a | (static_cast<uint64_t>(counts.binned_b) << 32);
      record[4] = counts.last_a | (static_cast<uint64_t>(counts.last_b) << 32);
      record[5] = counts.above_a | (static_cast<uint64_t>(counts.above_b) << 32);
      record[6] = counts.binned_other | (static_cast<uint64_t>(counts.last_other) << 32);
      record[7] = counts.above_other;
      memory.put_record(block + window_bytes + kRecordBytes + kRecordBytes * counts.read, record);
    }
  }

  const bool all_pages = expected.pages_done == desc.pages;
  if (desc.hist_dump && expected.set_used && (finished || (ending == ENDING_ABORTED && all_pages))) {
    for (int bin = 0; bin < kBins; ++bin) {
      memory.put(base + kHistDumpBase + 8 * bin, hist.a[bin] | (uint64_t(hist.b[bin]) << 32));
    }
    memory.put(base + kHistDumpBase + 8 * kBins, hist.above_a | (uint64_t(hist.above_b) << 32));
  }

  if (ending != ENDING_ABORTED) {
    const LlrResult& llr = expected.llr;
    uint64_t record[22] = {};
    record[0] = (desc.job_id & 0xFFFFu) | (static_cast<uint64_t>(status & 0xF) << 16) |
                (static_cast<uint64_t>(expected.set_index & 1) << 20) |
                (uint64_t(expected.set_used) << 21) | (uint64_t(expected.held) << 22) |
                (uint64_t(expected.saturated) << 23) | (uint64_t(llr.valid) << 24) |
                (uint64_t(expected.bisect_found) << 25) |
                (static_cast<uint64_t>(expected.pages_done & 0xFFFFu) << 32);
    record[1] = expected.reads_done | (static_cast<uint64_t>(code8(expected.bisect_level)) << 32);
    if (llr.valid) {
      record[2] = code8(llr.valley);
      for (int k = 0; k < kSoftLevels; ++k) {
        record[2] |= static_cast<uint64_t>(code8(llr.soft[k])) << (8 * k + 8);
      }
      for (int region = 0; region < kRegions; ++region) {
        const int beat = 3 + region / 4;
        const int lsb = 16 * (region % 4);
        record[beat] |= static_cast<uint64_t>(static_cast<uint16_t>(llr.value[region])) << lsb;
        expected.llr_fields.push_back(
            LlrField{(base + 8 * beat) & kAddressMask, lsb, region});
      }
      record[5] = llr.zero_a | (static_cast<uint64_t>(llr.zero_b) << 8);
      for (int region = 0; region < kRegions; ++region) {
        record[6 + region] = llr.sum_a[region] & ((1ull << 40) - 1);
        record[14 + region] = llr.sum_b[region] & ((1ull << 40) - 1);
      }
    }
    for (int beat = 0; beat < 22; ++beat) memory.put(base + 8 * beat, record[beat]);
  }
  expected.mem_complete = ending != ENDING_ABORTED;

  // Completion
  Completion& completion = expected.completion;
  completion.job_id = desc.job_id & 0xFFFFu;
  completion.status = status;
  completion.set_index = expected.set_index;
  completion.set_used = expected.set_used;
  completion.held = expected.held;
  completion.saturated = expected.saturated;
  completion.valley = expected.llr.valley;
  completion.valley_valid = expected.llr.valid;
  completion.bisect_level = expected.bisect_level;
  completion.bisect_found = expected.bisect_found;
  completion.pages_done = expected.pages_done;
  completion.pack(expected.comp_lo, expected.comp_hi);
  return expected;
}

}  // namespace ryg
