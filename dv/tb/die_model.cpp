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
// Bus cycles
// ----------------------------------------------------------------------------
void Die::command(uint8_t byte) {
  if (busy_ != 0) {
    error(format("command %02Xh while busy", byte));
    return;
  }
  const bool open = sequence_ == Sequence::kReadAddress ||
                    sequence_ == Sequence::kFeatureAddress || sequence_ == Sequence::kFeatureData;
  const bool confirm = byte == profile_.read_confirm && sequence_ == Sequence::kReadAddress;
  if (open && !confirm && !interrupted_) error(format("command %02Xh abandons a sequence", byte));
  interrupted_ = false;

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
    event.level_index = sense_level_;
    event.offset = offset_[sense_level_];
    reads_->push_back(event);
    last_read_ = static_cast<int>(reads_->size()) - 1;
    if (event.column % 8 != 0) error(format("column %u is not beat aligned", event.column));

    const int mode = sense_mode();
    const double level_mv =
        population_[mode].level_mv.at(static_cast<size_t>(sense_level_ - level_base(mode)));
    Page& current = page(event.row);
    register_valid_ = true;
    register_row_ = event.row;
    register_first_beat_ = static_cast<int>(event.column / 8);
    register_beat_ = register_first_beat_;
    register_offset_ = event.offset;
    register_threshold_ = level_mv + event.offset * profile_.millivolts_per_code;
    register_sense_ = current.senses[event.offset]++;
    busy_ = profile_.t_read;
    sequence_ = Sequence::kReadReady;
    return;
  }
  if (byte == profile_.read_cmd) {
    sequence_ = Sequence::kReadAddress;
    bytes_.clear();
  } else if (byte == profile_.feature_cmd) {
    sequence_ = Sequence::kFeatureAddress;
    bytes_.clear();
  } else {
    error(format("unknown command %02Xh", byte));
    sequence_ = Sequence::kIdle;
  }
}

void Die::address(uint8_t byte) {
  if (busy_ != 0) {
    error(format("address %02Xh while busy", byte));
    return;
  }
  if (sequence_ == Sequence::kReadAddress && bytes_.size() < 5) {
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
    error(format("data-in %02Xh while busy", byte));
    return;
  }
  if (sequence_ != Sequence::kFeatureData) {
    error(format("unexpected data-in cycle %02Xh", byte));
    return;
  }
  bytes_.push_back(byte);
  if (bytes_.size() < 4) return;

  sequence_ = Sequence::kIdle;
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

void Die::begin_dout(int beats) {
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
  if (!register_valid_ || register_beat_ >= kDiePageBeats) return 0;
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
