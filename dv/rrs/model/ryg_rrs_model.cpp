// ============================================================================
// ryg_rrs_model.cpp
// Reference model of requests, offsets and channel LLRs
// ============================================================================

#include "ryg_rrs_model.h"

#include <algorithm>
#include <cstdlib>

namespace tb::rrs {

namespace {

int sign_extend(uint32_t value, int bits) {
  const uint32_t mask = (1u << bits) - 1u;
  const uint32_t sign = 1u << (bits - 1);
  value &= mask;
  return static_cast<int>((value ^ sign)) - static_cast<int>(sign);
}

uint32_t field(uint32_t word, int low, int width) { return (word >> low) & ((1u << width) - 1u); }

}  // namespace

// ----------------------------------------------------------------------------
// Modes
// ----------------------------------------------------------------------------
int mode_base(int mode) {
  static constexpr std::array<int, kModes> kBase = {0, 1, 4, 11};
  return kBase[mode & 3];
}

int mode_levels(int mode) {
  static constexpr std::array<int, kModes> kLevels = {1, 3, 7, 15};
  return kLevels[mode & 3];
}

bool operator==(const RrsCompletion& a, const RrsCompletion& b) {
  return a.tag == b.tag && a.status == b.status && a.attempts == b.attempts && a.step == b.step &&
         a.soft_started == b.soft_started && a.info == b.info;
}

// ----------------------------------------------------------------------------
// Register image
// ----------------------------------------------------------------------------
LevelEntry RrsConfigImage::level(int entry) const {
  const uint32_t word0 = level_word0[entry];
  const uint32_t word1 = level_word1[entry];
  LevelEntry level;
  level.change_start = static_cast<int>(field(word0, 0, 7));
  level.read_start   = static_cast<int>(field(word0, 8, 7));
  level.encoding     = static_cast<int>(field(word0, 16, 2));
  level.field_width  = static_cast<int>(field(word0, 20, 4));
  level.bit_pos      = static_cast<int>(field(word0, 24, 3));
  level.polarity     = static_cast<int>(field(word0, 31, 1));
  level.const_bits   = static_cast<int>(field(word1, 0, 8));
  level.min_offset   = sign_extend(field(word1, 8, 8), 8);
  level.max_offset   = sign_extend(field(word1, 16, 8), 8);
  return level;
}

bool RrsConfigImage::apply_write(uint32_t address, uint32_t data) {
  if (address & 3u) return false;

  // Single registers
  switch (address) {
    case 0x0008:
    case 0x0014:
    case 0x0018:
      return true;
    case 0x001C:
      die_last       = static_cast<int>(field(data, 0, 2));
      history_enable = field(data, 4, 1) != 0;
      retry_steps    = static_cast<int>(field(data, 8, 6));
      restore_modes  = static_cast<int>(field(data, 16, 4));
      poll_start     = static_cast<int>(field(data, 24, 7));
      return true;
    case 0x0020:
      watchdog = field(data, 0, 16);
      return true;
    case 0x0024:
      poll_delay = field(data, 0, 16);
      return true;
    case 0x0028:
      poll_interval = field(data, 0, 16);
      return true;
    case 0x002C:
      poll_limit = field(data, 0, 16);
      return true;
    case 0x0030:
      verdict_timeout = field(data, 0, 24);
      return true;
    case 0x0034:
      ready_mask = static_cast<int>(field(data, 0, 8));
      fail_mask  = static_cast<int>(field(data, 8, 8));
      return true;
    case 0x0038:
      hard_llr = static_cast<int>(field(data, 0, 4));
      return true;
    default:
      break;
  }

  // Tables
  if (address >= 0x0080 && address < 0x0090) {
    const int table = static_cast<int>((address - 0x0080) / 4);
    soft_step[table] = static_cast<int>(field(data, 0, 8));
    scale[table]     = static_cast<int>(field(data, 8, 4));
    return true;
  }
  if (address >= 0x0100 && address < 0x0180) {
    const int table  = static_cast<int>((address - 0x0100) / 0x20);
    const int region = static_cast<int>((address - 0x0100) % 0x20 / 4);
    llr_table[table][region] = static_cast<int16_t>(sign_extend(data, 16));
    return true;
  }
  if (address >= 0x0180 && address < 0x01C0) {
    history[(address - 0x0180) / 4] = static_cast<int>(field(data, 0, 5));
    return true;
  }
  if (address >= 0x01C0 && address < 0x0200) {
    PageType& entry = page_type[(address - 0x01C0) / 4];
    entry.mode       = static_cast<int>(field(data, 0, 2));
    entry.level_mask = static_cast<uint16_t>(field(data, 16, 15));
    return true;
  }
  if (address >= 0x0400 && address < 0x0400 + 8u * kLevelEntries) {
    const int entry = static_cast<int>((address - 0x0400) / 8);
    if ((address & 4u) == 0) {
      level_word0[entry] = data;
    } else {
      level_word1[entry] = data & 0x00FFFFFFu;
    }
    return true;
  }
  if (address >= 0x0500 && address < 0x0510) {
    mode_word[(address - 0x0500) / 4] = data & 0x7F7Fu;
    return true;
  }
  if (address >= 0x0800 && address < 0x0800 + 4u * kTemplates) {
    template_word[(address - 0x0800) / 4] = static_cast<uint16_t>(data);
    return true;
  }
  if (address >= 0x1000 && address < 0x1000 + 0x40u * kGroups) {
    const int level = static_cast<int>((address & 0x3Fu) / 4);
    if (level >= kModeLevels) return false;
    tracked[(address - 0x1000) / 0x40][level] = static_cast<int8_t>(sign_extend(data, 8));
    return true;
  }
  if (address >= 0x2000 && address < 0x2000 + 0x40u * kRetryStepsMax) {
    const int level = static_cast<int>((address & 0x3Fu) / 4);
    if (level >= kModeLevels) return false;
    retry[(address - 0x2000) / 0x40][level] = static_cast<int8_t>(sign_extend(data, 8));
    return true;
  }
  return false;
}

// ----------------------------------------------------------------------------
// Descriptor check and latched values
// ----------------------------------------------------------------------------
bool descriptor_valid(const RrsConfigImage& cfg, const RrsRequest& req) {
  if (req.die < 0 || req.die > cfg.die_last) return false;
  if (req.beats < 1 || req.beats > kBeatsMax) return false;

  const PageType& page = cfg.page_type[req.page_type & 15];
  const uint16_t levels = static_cast<uint16_t>((1u << mode_levels(page.mode)) - 1u);
  if ((page.level_mask & levels) == 0) return false;

  const bool steps_bad = cfg.retry_steps == 0 || cfg.retry_steps > kRetryStepsMax;
  if (steps_bad && req.hard_limit != 0) return false;
  if (req.hard_limit == 0 && !req.soft_enable) return false;
  if (req.soft_enable && cfg.soft_step[req.llr_table & 3] == 0) return false;
  return true;
}

Latched latch(const RrsConfigImage& cfg, const RrsRequest& req) {
  Latched latched;
  const int stored = cfg.history[req.group & 15];
  latched.history_step = stored < cfg.retry_steps ? stored : 0;
  latched.soft_step = cfg.soft_step[req.llr_table & 3];

  if (req.soft_enable) {
    const PageType& page = cfg.page_type[req.page_type & 15];
    for (int level = 0; level < mode_levels(page.mode); ++level) {
      if (!((page.level_mask >> level) & 1u)) continue;
      const LevelEntry entry = cfg.level(mode_base(page.mode) + level);
      if (entry.max_offset - entry.min_offset < 6 * latched.soft_step) latched.soft_range = true;
    }
  }
  return latched;
}

// ----------------------------------------------------------------------------
// Offsets
// ----------------------------------------------------------------------------
int clamp_offset(int value, int low, int high) { return std::max(low, std::min(value, high)); }

uint16_t written_levels(const RrsConfigImage& cfg, int mode, uint16_t level_mask) {
  const int count = mode_levels(mode);
  const int base = mode_base(mode);
  const uint16_t masked = static_cast<uint16_t>(level_mask & ((1u << count) - 1u));
  uint16_t written = masked;
  for (int level = 0; level < count; ++level) {
    if ((masked >> level) & 1u) continue;
    const int start = cfg.level(base + level).change_start;
    for (int other = 0; other < count; ++other) {
      if (((masked >> other) & 1u) && cfg.level(base + other).change_start == start) {
        written = static_cast<uint16_t>(written | (1u << level));
      }
    }
  }
  return written;
}

ModeOffsets read_offsets(const RrsConfigImage& cfg, int group, int mode, int step, int soft_index,
                         int soft_step) {
  ModeOffsets offsets{};
  const int base = mode_base(mode);
  for (int level = 0; level < mode_levels(mode); ++level) {
    const LevelEntry entry = cfg.level(base + level);
    const int sum = cfg.tracked[group & 15][level] + cfg.retry[step & 31][level];
    if (soft_index < 0) {
      offsets[level] = clamp_offset(sum, entry.min_offset, entry.max_offset);
      continue;
    }

    // A level narrower than six steps only appears here when it shares a
    // template with a masked level, and then it is clamped per read.
    const int shift = (soft_index - kSoftCentre) * soft_step;
    if (entry.max_offset - entry.min_offset < 6 * soft_step) {
      offsets[level] = clamp_offset(sum + shift, entry.min_offset, entry.max_offset);
    } else {
      const int centre = clamp_offset(sum, entry.min_offset + 3 * soft_step,
                                      entry.max_offset - 3 * soft_step);
      offsets[level] = centre + shift;
    }
  }
  return offsets;
}

// ----------------------------------------------------------------------------
// Soft state and LLRs
// ----------------------------------------------------------------------------
SoftCell soft_update(const SoftCell& cell, int soft_index, int bit) {
  if (soft_index == kSoftCentre) return SoftCell{bit & 1, 0, false};

  SoftCell next = cell;
  if (next.noisy || (bit & 1) == next.centre) return next;
  if (soft_index < kSoftCentre) {
    if (next.delta < 0) {
      next.noisy = true;
    } else {
      ++next.delta;
    }
  } else {
    if (next.delta > 0) {
      next.noisy = true;
    } else {
      --next.delta;
    }
  }
  return next;
}

SoftCell soft_combine(const std::array<int, kSoftReads>& bits_by_index) {
  SoftCell cell;
  for (int index : kSoftOrder) cell = soft_update(cell, index, bits_by_index[index]);
  return cell;
}

int16_t saturating_negate(int16_t value) {
  return value == INT16_MIN ? INT16_MAX : static_cast<int16_t>(-value);
}

int scale_llr(int value, int scale) {
  int magnitude = std::abs(value);
  if (scale > 0) magnitude = (magnitude + (1 << (scale - 1))) >> scale;
  magnitude = std::min(magnitude, kChannelMax);
  return value < 0 ? -magnitude : magnitude;
}

std::array<int, kSoftReads> scaled_table(const RrsConfigImage& cfg, int table) {
  const auto& entries = cfg.llr_table[table & 3];
  const int scale = cfg.scale[table & 3];
  std::array<int, kSoftReads> scaled{};
  for (int delta = -3; delta <= 3; ++delta) {
    int value = 0;
    if (delta > 0) {
      value = entries[delta];
    } else if (delta < 0) {
      value = saturating_negate(entries[7 + delta]);
    } else {
      value = std::min<int>(entries[0], saturating_negate(entries[7]));
    }
    scaled[delta + 3] = scale_llr(value, scale);
  }
  return scaled;
}

int soft_channel_llr(const std::array<int, kSoftReads>& scaled, const SoftCell& cell) {
  if (cell.noisy) return 0;
  const int value = scaled[cell.delta + 3];
  return cell.centre == 0 ? value : -value;
}

BeatLlrs hard_llrs(uint64_t raw, int hard_llr) {
  BeatLlrs llrs{};
  for (int cell = 0; cell < kBeatCells; ++cell) {
    llrs[cell] = ((raw >> cell) & 1u) ? -hard_llr : hard_llr;
  }
  return llrs;
}

std::vector<BeatLlrs> soft_llrs(const std::array<int, kSoftReads>& scaled, const SoftRaw& raw) {
  const size_t beats = raw[kSoftOrder.back()].size();
  std::vector<BeatLlrs> out(beats);
  for (size_t beat = 0; beat < beats; ++beat) {
    std::array<uint64_t, kSoftReads> words{};
    for (int index = 0; index < kSoftReads; ++index) {
      words[index] = beat < raw[index].size() ? raw[index][beat] : 0;
    }
    for (int cell = 0; cell < kBeatCells; ++cell) {
      std::array<int, kSoftReads> bits{};
      for (int index = 0; index < kSoftReads; ++index) {
        bits[index] = static_cast<int>((words[index] >> cell) & 1u);
      }
      out[beat][cell] = soft_channel_llr(scaled, soft_combine(bits));
    }
  }
  return out;
}

// ----------------------------------------------------------------------------
// Predictor
// ----------------------------------------------------------------------------
RequestPredictor::RequestPredictor(const RrsConfigImage& cfg, const RrsRequest& req)
    : cfg_(cfg), req_(req) {
  latched_ = latch(cfg, req);
  const PageType& page = cfg.page_type[req.page_type & 15];
  mode_ = page.mode;
  mask_ = static_cast<uint16_t>(page.level_mask & ((1u << mode_levels(mode_)) - 1u));
  step_ = latched_.history_step;

  if (!descriptor_valid(cfg, req)) {
    finish(kStatusInvalid);
  } else if (req.hard_limit > 0) {
    plan_hard(0);
  } else if (latched_.soft_range) {
    finish(kStatusSoftRange);
  } else {
    plan_soft(0);
  }
}

void RequestPredictor::plan_hard(int attempt) {
  next_ = ReadPrediction{};
  next_.attempt = attempt;
  next_.step = (latched_.history_step + attempt) % cfg_.retry_steps;
  next_.checked = mask_;
  phase_ = Phase::kRead;
}

void RequestPredictor::plan_soft(int position) {
  next_ = ReadPrediction{};
  next_.soft = true;
  next_.attempt = attempts_;
  next_.step = latched_.history_step;
  next_.position = position;
  next_.soft_index = kSoftOrder[position];
  next_.checked = mask_;
  phase_ = Phase::kRead;
}

ReadPrediction RequestPredictor::next_read(const RrsConfigImage& cfg) const {
  ReadPrediction read = next_;
  read.offsets =
      read_offsets(cfg, req_.group, mode_, read.step, read.soft_index, latched_.soft_step);
  read.written = written_levels(cfg, mode_, mask_);
  return read;
}

void RequestPredictor::read_issued() {
  if (phase_ != Phase::kRead) return;
  if (next_.soft) {
    soft_started_ = true;
  } else {
    attempts_ = next_.attempt + 1;
    step_ = next_.step;
  }
  phase_ = Phase::kDataOut;
}

bool RequestPredictor::delivering() const {
  return phase_ == Phase::kDataOut && (!next_.soft || next_.position == kSoftReads - 1);
}

bool RequestPredictor::data_out(const RrsConfigImage& cfg, const std::vector<uint64_t>& raw) {
  if (phase_ != Phase::kDataOut) return false;

  if (!next_.soft) {
    delivery_.clear();
    for (uint64_t word : raw) delivery_.push_back(hard_llrs(word, cfg.hard_llr));
    phase_ = Phase::kVerdict;
    return true;
  }

  soft_raw_[next_.soft_index] = raw;
  if (next_.position < kSoftReads - 1) {
    plan_soft(next_.position + 1);
    return false;
  }
  delivery_ = soft_llrs(scaled_table(cfg, req_.llr_table), soft_raw_);
  phase_ = Phase::kVerdict;
  return true;
}

void RequestPredictor::verdict(bool pass, uint16_t info) {
  if (phase_ != Phase::kVerdict) return;
  info_ = info;
  if (pass) {
    if (!next_.soft && cfg_.history_enable) history_ = HistoryWrite{true, req_.group, next_.step};
    finish(kStatusOk);
    return;
  }
  after_failure();
}

void RequestPredictor::after_failure() {
  if (next_.soft) {
    finish(kStatusUncorrectable);
  } else if (next_.attempt + 1 < req_.hard_limit) {
    plan_hard(next_.attempt + 1);
  } else if (!req_.soft_enable) {
    finish(kStatusUncorrectable);
  } else if (latched_.soft_range) {
    finish(kStatusSoftRange);
  } else {
    plan_soft(0);
  }
}

void RequestPredictor::end(int status) { finish(status); }

void RequestPredictor::finish(int status) {
  completion_ = RrsCompletion{req_.tag, status, attempts_, step_, soft_started_, info_};
  phase_ = Phase::kDone;
}

}  // namespace tb::rrs
