// ============================================================================
// die_model.cpp
// NAND die behaviour and threshold-voltage populations
// ============================================================================

#include "die_model.h"

#include <algorithm>

namespace tb {

// ----------------------------------------------------------------------------
// Populations
// ----------------------------------------------------------------------------
Population Population::standard(int mode) {
  Population population;
  population.read_noise_mv = 15.0;
  population.states.push_back({-1500.0, 350.0, 1.0, 40.0});
  const int programmed = (1 << (mode + 1)) - 1;
  const double first = mode == 0 ? 1500.0 : (mode == 1 ? 600.0 : (mode == 2 ? 400.0 : 300.0));
  const double spacing = mode == 1 ? 1200.0 : (mode == 2 ? 600.0 : 300.0);
  const double sigma = mode == 0 ? 300.0 : (mode == 1 ? 150.0 : (mode == 2 ? 100.0 : 60.0));
  for (int state = 0; state < programmed; ++state) {
    const double retention = -40.0 - 10.0 * state;
    population.states.push_back({first + spacing * state, sigma, 1.0, retention});
  }
  for (size_t level = 0; level + 1 < population.states.size(); ++level) {
    const double low = population.states[level].mean_mv + population.states[level].retention_mv;
    const double high =
        population.states[level + 1].mean_mv + population.states[level + 1].retention_mv;
    population.level_mv.push_back(level == 0 && mode == 0 ? 0.0 : 0.5 * (low + high));
  }
  return population;
}

Population Population::erased(int mode) {
  Population population = standard(mode);
  for (size_t state = 1; state < population.states.size(); ++state)
    population.states[state].weight = 0.0;
  population.states[0] = {-4000.0, 100.0, 1.0, 0.0};
  return population;
}

// ----------------------------------------------------------------------------
// Die
// ----------------------------------------------------------------------------
Die::Die(int target, uint64_t seed, const uint64_t* cycle, ErrorLog* errors,
         std::vector<ReadEvent>* reads, std::vector<FeatureEvent>* features)
    : target_(target),
      seed_(seed),
      cycle_(cycle),
      errors_(errors),
      reads_(reads),
      features_(features),
      noise_(mix_seed(seed, 0x6E6F697365ull + static_cast<uint64_t>(target))) {
  for (int mode = 0; mode < 4; ++mode) population_[mode] = Population::standard(mode);
}

void Die::error(const std::string& message) {
  errors_->add(format("die%d", target_), format("cycle %llu: %s",
                                                static_cast<unsigned long long>(*cycle_),
                                                message.c_str()));
}

void Die::set_population(int mode, const Population& population) {
  population_[mode & 3] = population;
  pages_.clear();
}

Die::Page& Die::page(uint32_t row) {
  const int mode = sense_mode();
  const uint64_t key = (static_cast<uint64_t>(mode) << 32) | row;
  auto found = pages_.find(key);
  if (found != pages_.end()) return found->second;

  Page& fresh = pages_[key];
  const Population& population = population_[mode];
  double total = 0.0;
  for (const auto& state : population.states) total += state.weight;
  Rng rng(mix_seed(seed_, (static_cast<uint64_t>(target_) << 40) ^ key));
  fresh.vt.resize(kDiePageCells);
  fresh.state.resize(kDiePageCells);
  for (int cell = 0; cell < kDiePageCells; ++cell) {
    double pick = rng.uniform() * total;
    size_t state = 0;
    while (state + 1 < population.states.size() &&
           (population.states[state].weight <= 0.0 || pick >= population.states[state].weight)) {
      pick -= population.states[state].weight;
      ++state;
    }
    const StateDist& dist = population.states[state];
    fresh.state[cell] = static_cast<uint8_t>(state);
    fresh.vt[cell] = static_cast<float>(rng.gaussian(dist.mean_mv + dist.retention_mv,
                                                     dist.sigma_mv));
  }
  return fresh;
}

int Die::sense_mode() const {
  int mode = 0;
  while (mode < 3 && sense_level_ >= level_base(mode + 1)) ++mode;
  return mode;
}

void Die::script_cell(uint32_t row, uint32_t cell, const CellScript& script) {
  page(row).scripts[cell] = script;
}

uint8_t Die::cell_state(uint32_t row, uint32_t cell) { return page(row).state.at(cell); }
float Die::cell_vt(uint32_t row, uint32_t cell) { return page(row).vt.at(cell); }

std::vector<uint64_t> Die::class_map(uint32_t row, uint32_t column, int level_in_mode,
                                     int page_beats) {
  Page& current = page(row);
  std::vector<uint64_t> words(static_cast<size_t>(page_beats) * 2, 0);
  const int first_cell = static_cast<int>(column / 8) * 64;
  for (int cell = 0; cell < page_beats * 64; ++cell) {
    const int state = current.state.at(static_cast<size_t>(first_cell + cell));
    uint64_t cls = 2 + (cell & 1);
    if (state == level_in_mode) cls = 0;
    else if (state == level_in_mode + 1) cls = 1;
    words[cell / 32] |= cls << (2 * (cell % 32));
  }
  return words;
}

// ----------------------------------------------------------------------------
// Sensing
// ----------------------------------------------------------------------------
uint64_t Die::sense_beat(Page& current, int beat, double threshold_mv, int offset,
                         int sense_number) {
  const int mode = sense_mode();
  const double noise = population_[mode].read_noise_mv;
  const bool polarity = profile_.polarity;
  uint64_t word = 0;
  for (int bit = 0; bit < 64; ++bit) {
    const int cell = beat * 64 + bit;
    double vt = current.vt[static_cast<size_t>(cell)];
    if (noise > 0.0) vt += noise * noise_.gaussian();
    bool conducting = vt < threshold_mv;
    if (!current.scripts.empty()) {
      auto script = current.scripts.find(static_cast<uint32_t>(cell));
      if (script != current.scripts.end()) {
        conducting = false;
        for (const auto& run : script->second.runs)
          conducting = conducting || (offset >= run.first && offset <= run.second);
        for (int flicker : script->second.flicker)
          if (flicker == offset && (sense_number & 1)) conducting = !conducting;
      }
    }
    const bool data = conducting ? !polarity : polarity;
    word |= static_cast<uint64_t>(data) << bit;
  }
  return word;
}

std::vector<uint64_t> Die::sense_page(uint32_t row, int offset, int first_beat, int beats) {
  Page& current = page(row);
  const int mode = sense_mode();
  const double level_mv =
      population_[mode].level_mv.at(static_cast<size_t>(sense_level_ - level_base(mode)));
  std::vector<uint64_t> beats_out;
  for (int beat = 0; beat < beats; ++beat)
    beats_out.push_back(sense_beat(current, first_beat + beat,
                                   level_mv + offset * profile_.millivolts_per_code, offset, 0));
  return beats_out;
}

// ----------------------------------------------------------------------------
// Page-type sensing
// ----------------------------------------------------------------------------
Die::Page& Die::page_of_mode(int mode, uint32_t row) {
  const int saved = sense_level_;
  sense_level_ = level_base(mode);
  Page& found = page(row);
  sense_level_ = saved;
  return found;
}

uint64_t Die::sense_levels(Page& current, int beat) {
  const Population& population = population_[register_spec_.mode & 3];
  const int levels = mode_levels(register_spec_.mode);
  Rng noise(mix_seed(register_noise_seed_, static_cast<uint64_t>(beat)));
  uint64_t word = 0;
  for (int bit = 0; bit < 64; ++bit) {
    const int cell = beat * 64 + bit;
    double vt = current.vt[static_cast<size_t>(cell)];
    if (population.read_noise_mv > 0.0) vt += population.read_noise_mv * noise.gaussian();
    int below = 0;
    for (int level = 0; level < levels; ++level)
      if (((register_spec_.level_mask >> level) & 1) && register_levels_mv_[level] < vt) ++below;
    const bool data = profile_.polarity != ((below & 1) == 0);
    word |= static_cast<uint64_t>(data) << bit;
  }
  return word;
}

std::vector<uint64_t> Die::written_page(uint32_t row, int first_beat, int beats) {
  auto spec = row_pages_.find(row);
  if (spec == row_pages_.end()) throw TestAbort(format("row %06X has no page type", row));
  Page& current = page_of_mode(spec->second.mode, row);
  std::vector<uint64_t> words;
  for (int beat = first_beat; beat < first_beat + beats; ++beat) {
    uint64_t word = 0;
    for (int bit = 0; bit < 64; ++bit) {
      const int state = current.state.at(static_cast<size_t>(beat * 64 + bit));
      int below = 0;
      for (int level = 0; level < state; ++level) below += (spec->second.level_mask >> level) & 1;
      const bool data = profile_.polarity != ((below & 1) == 0);
      word |= static_cast<uint64_t>(data) << bit;
    }
    words.push_back(word);
  }
  return words;
}

// ----------------------------------------------------------------------------
// Bus cycles
// ----------------------------------------------------------------------------
void Die::busy_command(const char* what, uint8_t byte) {
  ++ignored_cycles_;
  if (busy_errors_) error(format("%s %02Xh while busy", what, byte));
}

void Die::command(uint8_t byte) {
  // Status reads are taken while busy
  if (byte == profile_.status_cmd || byte == profile_.status_row_cmd) {
    const bool open =
        sequence_ == Sequence::kReadAddress || sequence_ == Sequence::kFeatureAddress ||
        sequence_ == Sequence::kFeatureData || sequence_ == Sequence::kColumnAddress;
    if (open && !interrupted_) error(format("command %02Xh abandons a sequence", byte));
    interrupted_ = false;
    bytes_.clear();
    if (byte == profile_.status_cmd) {
      sequence_ = Sequence::kIdle;
      output_status_ = true;
      ++status_reads_;
    } else {
      sequence_ = Sequence::kStatusAddress;
    }
    return;
  }

  if (busy_ != 0) {
    busy_command("command", byte);
    return;
  }
  const bool open = sequence_ == Sequence::kReadAddress || sequence_ == Sequence::kFeatureAddress ||
                    sequence_ == Sequence::kFeatureData || sequence_ == Sequence::kStatusAddress ||
                    sequence_ == Sequence::kColumnAddress;
  const bool confirm = byte == profile_.read_confirm && sequence_ == Sequence::kReadAddress;
  const bool column_confirm =
      byte == profile_.column_confirm && sequence_ == Sequence::kColumnAddress;
  if (open && !confirm && !column_confirm && !interrupted_)
    error(format("command %02Xh abandons a sequence", byte));
  interrupted_ = false;

  if (column_confirm) {
    confirm_column();
    return;
  }
  if (confirm) {
    if (bytes_.size() != 5) {
      error(format("read confirm after %zu address cycles", bytes_.size()));
      sequence_ = Sequence::kIdle;
      return;
    }
    ReadEvent event;
    event.cycle = *cycle_;
    event.target = target_;
    event.column = bytes_[0] | (bytes_[1] << 8);
    event.row = bytes_[2] | (bytes_[3] << 8) | (static_cast<uint32_t>(bytes_[4]) << 16);
    event.offsets = offset_;
    if (event.column % 8 != 0) error(format("column %u is not beat aligned", event.column));

    auto spec = row_pages_.find(event.row);
    register_multi_ = spec != row_pages_.end();
    if (register_multi_) {
      // Every sensed level at its applied offset
      register_spec_ = spec->second;
      const int mode = register_spec_.mode & 3;
      const Population& population = population_[mode];
      int lowest = -1;
      for (int level = 0; level < mode_levels(mode); ++level) {
        register_levels_mv_[static_cast<size_t>(level)] =
            population.level_mv.at(static_cast<size_t>(level)) +
            offset_[static_cast<size_t>(level_index(mode, level))] * profile_.millivolts_per_code;
        if (lowest < 0 && ((register_spec_.level_mask >> level) & 1)) lowest = level;
      }
      event.mode = mode;
      event.level_mask = register_spec_.level_mask;
      event.level_index = level_index(mode, lowest < 0 ? 0 : lowest);
      event.offset = offset_[static_cast<size_t>(event.level_index)];
      page_of_mode(mode, event.row);
      register_noise_seed_ = mix_seed(seed_, 0x5245414400000000ull ^
                                                 (static_cast<uint64_t>(target_) << 40) ^
                                                 array_reads_);
    } else {
      event.level_index = sense_level_;
      event.offset = offset_[sense_level_];
      const int mode = sense_mode();
      const double level_mv =
          population_[mode].level_mv.at(static_cast<size_t>(sense_level_ - level_base(mode)));
      Page& current = page(event.row);
      register_threshold_ = level_mv + event.offset * profile_.millivolts_per_code;
      register_sense_ = current.senses[event.offset]++;
    }
    ++array_reads_;
    reads_->push_back(event);
    last_read_ = static_cast<int>(reads_->size()) - 1;

    register_valid_ = true;
    register_row_ = event.row;
    register_first_beat_ = static_cast<int>(event.column / 8);
    register_beat_ = register_first_beat_;
    register_offset_ = event.offset;
    register_fail_ = fail_reads_ > 0;
    if (fail_reads_ > 0) --fail_reads_;
    output_status_ = false;
    busy_ = profile_.t_read;
    sequence_ = Sequence::kReadReady;
    return;
  }
  if (byte == profile_.read_cmd) {
    sequence_ = Sequence::kReadAddress;
    output_status_ = false;
    bytes_.clear();
  } else if (byte == profile_.feature_cmd) {
    sequence_ = Sequence::kFeatureAddress;
    bytes_.clear();
  } else if (byte == profile_.column_cmd) {
    sequence_ = Sequence::kColumnAddress;
    bytes_.clear();
  } else {
    error(format("unknown command %02Xh", byte));
    sequence_ = Sequence::kIdle;
  }
}

void Die::confirm_column() {
  sequence_ = Sequence::kIdle;
  if (bytes_.size() != 5) {
    error(format("column data-out confirm after %zu address cycles", bytes_.size()));
    return;
  }
  const uint32_t column = bytes_[0] | (bytes_[1] << 8);
  const uint32_t row =
      bytes_[2] | (bytes_[3] << 8) | (static_cast<uint32_t>(bytes_[4]) << 16);
  if (column % 8 != 0) error(format("column %u is not beat aligned", column));
  if (!register_valid_) error("column data-out with no page read");
  else if (row != register_row_)
    error(format("column data-out of row %06X while the page register holds row %06X", row,
                 register_row_));
  register_first_beat_ = static_cast<int>(column / 8);
  register_beat_ = register_first_beat_;
  output_status_ = false;
}

void Die::address(uint8_t byte) {
  if (sequence_ == Sequence::kStatusAddress) {
    bytes_.push_back(byte);
    if (bytes_.size() == 3) {
      sequence_ = Sequence::kIdle;
      output_status_ = true;
      ++status_reads_;
    }
    return;
  }
  if (busy_ != 0) {
    busy_command("address", byte);
    return;
  }
  if ((sequence_ == Sequence::kReadAddress || sequence_ == Sequence::kColumnAddress) &&
      bytes_.size() < 5) {
    bytes_.push_back(byte);
  } else if (sequence_ == Sequence::kFeatureAddress) {
    feature_addr_ = byte;
    bytes_.clear();
    sequence_ = Sequence::kFeatureData;
  } else {
    error(format("unexpected address cycle %02Xh", byte));
  }
}

void Die::data_in(uint8_t byte) {
  if (busy_ != 0) {
    busy_command("data-in", byte);
    return;
  }
  if (sequence_ != Sequence::kFeatureData) {
    error(format("unexpected data-in cycle %02Xh", byte));
    return;
  }
  bytes_.push_back(byte);
  if (bytes_.size() < 4) return;

  sequence_ = Sequence::kIdle;
  if (profile_.levels_per_feature > 1) {
    set_feature_levels();
    busy_ = profile_.t_feat;
    return;
  }
  const int index = feature_addr_ - profile_.feature_addr_base;
  if (index < 0 || index >= 26) {
    error(format("feature address %02Xh outside the profile", feature_addr_));
    return;
  }
  for (int param = 0; param < 4; ++param)
    if (param != profile_.offset_param && bytes_[param] != profile_.param_fill)
      error(format("feature parameter P%d is %02Xh, expected %02Xh", param + 1, bytes_[param],
                   profile_.param_fill));
  int offset = 0;
  if (!profile_.decode(bytes_[profile_.offset_param], offset)) {
    error(format("offset byte %02Xh breaks the constant bits", bytes_[profile_.offset_param]));
    return;
  }
  offset_[index] = offset;
  features_->push_back({*cycle_, target_, index, offset});
  busy_ = profile_.t_feat;
}

// One feature holds levels_per_feature levels of a mode, parameter p holding
// level p of its group
void Die::set_feature_levels() {
  const int per_feature = profile_.levels_per_feature;
  const int index = feature_addr_ - profile_.feature_addr_base;
  int mode = -1;
  for (int candidate = 3; candidate >= 0 && mode < 0; --candidate) {
    const int features = (mode_levels(candidate) + per_feature - 1) / per_feature;
    if (index >= level_base(candidate) && index < level_base(candidate) + features)
      mode = candidate;
  }
  if (mode < 0) {
    error(format("feature address %02Xh outside the profile", feature_addr_));
    return;
  }
  const int first = (index - level_base(mode)) * per_feature;
  for (int param = 0; param < 4; ++param) {
    const int level = first + param;
    if (param >= per_feature || level >= mode_levels(mode)) {
      if (bytes_[param] != profile_.param_fill)
        error(format("feature parameter P%d is %02Xh, expected %02Xh", param + 1, bytes_[param],
                     profile_.param_fill));
      continue;
    }
    int offset = 0;
    if (!profile_.decode(bytes_[param], offset)) {
      error(format("offset byte %02Xh breaks the constant bits", bytes_[param]));
      continue;
    }
    offset_[level_index(mode, level)] = offset;
    features_->push_back({*cycle_, target_, level_index(mode, level), offset});
  }
}

void Die::begin_dout(int beats) {
  if (output_status_) {
    if (beats != 1) error(format("status read of %d beats", beats));
    return;
  }
  if (busy_ != 0) error("data-out while busy");
  if (!register_valid_) error("data-out with no page read");
  if (register_valid_) {
    register_beat_ = register_first_beat_;
    if (register_beat_ + beats > kDiePageBeats)
      error(format("data-out of %d beats from beat %d runs past the page", beats,
                   register_beat_));
  }
}

uint64_t Die::next_beat() {
  if (output_status_) {
    uint8_t status = 0;
    if (ready()) status = static_cast<uint8_t>(profile_.status_ready |
                                               (register_fail_ ? profile_.status_fail : 0));
    return status;
  }
  if (!register_valid_ || register_beat_ >= kDiePageBeats) return 0;
  if (register_multi_) return sense_levels(page_of_mode(register_spec_.mode, register_row_),
                                           register_beat_++);
  return sense_beat(page(register_row_), register_beat_++, register_threshold_, register_offset_,
                    register_sense_);
}

void Die::tick() {
  if (busy_ > 0) --busy_;
}

// ----------------------------------------------------------------------------
// Die array
// ----------------------------------------------------------------------------
DieArray::DieArray(uint64_t seed, const uint64_t* cycle, ErrorLog* errors) {
  for (int target = 0; target < kTargets; ++target)
    dies_.push_back(std::make_unique<Die>(target, seed, cycle, errors, &reads, &features));
}

}  // namespace tb
