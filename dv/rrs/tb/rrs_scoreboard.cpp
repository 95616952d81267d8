// ============================================================================
// rrs_scoreboard.cpp
// Request, read and delivery checks of the sequencer
// ============================================================================

#include "rrs_scoreboard.h"

#include <algorithm>

namespace tb::rrs {

namespace {

// The block writes HISTORY a few cycles after the verdict, so a request
// accepted in that window may latch either value.
constexpr uint64_t kHistoryWindow = 16;

// A completion may already be posted when an abort follows its verdict
// closely, so both outcomes are accepted in this window.
constexpr uint64_t kAbortWindow = 16;

// Abort to idle, after which no beat of an older delivery can appear
constexpr uint64_t kAbortIdle = 32;

// CMD.ABORT to its flush, when no flush is seen
constexpr uint64_t kAbortFlush = 8;

// Level-table writes between a read's pick and its array read
constexpr size_t kVersions = 4;

// LLR tables and HARD_LLR are taken when the DOUT entry is accepted, which
// the ports show only within this many cycles plus four per beat
constexpr uint64_t kDoutWindow = 256;
constexpr size_t kLlrVersions = 32;

bool same_llr_setup(const RrsConfigImage& a, const RrsConfigImage& b) {
  return a.hard_llr == b.hard_llr && a.llr_table == b.llr_table && a.scale == b.scale;
}

bool environment_status(int status) {
  return status == kStatusPhyTimeout || status == kStatusPhyLength ||
         status == kStatusStatusFail || status == kStatusDieTimeout;
}

const char* status_name(int status) {
  static const char* const kNames[] = {"OK",          "INVALID",     "UNCORRECTABLE",
                                       "SOFT_RANGE",  "ABORTED",     "PHY_TIMEOUT",
                                       "PHY_LENGTH",  "STATUS_FAIL", "DIE_TIMEOUT",
                                       "VERDICT_TIMEOUT"};
  return status >= 0 && status < 10 ? kNames[status] : "reserved";
}

std::string text(const RrsCompletion& completion) {
  return format("{tag 0x%02x %s attempts %d step %d soft %d info 0x%04x}", completion.tag,
                status_name(completion.status), completion.attempts, completion.step,
                completion.soft_started ? 1 : 0, completion.info);
}

}  // namespace

// ----------------------------------------------------------------------------
// Bookkeeping records
// ----------------------------------------------------------------------------
struct RrsScoreboard::Option {
  RequestPredictor predictor;
  uint64_t final_cycle = 0;
};

struct RrsScoreboard::Tracked {
  uint64_t id = 0;
  uint64_t accepted = 0;
  RrsRequest request{};
  int mode = 0;
  std::vector<Option> options;

  bool first_read = false;
  ReadPrediction last_read{};
  uint64_t last_read_cycle = 0;

  bool aborted = false;
  uint64_t abort_cycle = 0;
  bool cut = false;
  bool errored = false;

  int delivery_tag = -1;
  bool delivery_paired = false;
  uint64_t delivery_end = 0;

  // Latest matched verdict, and the info the request held before it
  uint64_t verdict_cycle = 0;
  bool verdict_seen = false;
  uint16_t info_before = 0;
  // Infos that a verdict meeting CMD.ABORT may leave in the completion
  std::vector<uint16_t> abort_infos;
};

struct RrsScoreboard::DataOut {
  uint64_t cycle = 0;
  uint64_t request = 0;
  bool cut = false;
  std::vector<std::vector<BeatLlrs>> expected;
  SoftRaw soft_raw{};
  bool soft = false;
};

struct RrsScoreboard::Delivery {
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  int tag = 0;
  bool aborted = false;
  std::vector<BeatLlrs> beats;
};

struct RrsScoreboard::Verdict {
  uint64_t cycle = 0;
  int tag = 0;
  bool pass = false;
  uint16_t info = 0;
};

// ----------------------------------------------------------------------------
// Setup
// ----------------------------------------------------------------------------
RrsScoreboard::RrsScoreboard(ErrorLog* errors) : errors_(errors) {
  versions_.push_back(config_);
  llr_versions_.emplace_back(0, config_);
}

RrsScoreboard::~RrsScoreboard() = default;

void RrsScoreboard::error(uint64_t cycle, const std::string& message) {
  errors_->add("rrs-scoreboard",
               format("cycle %llu: %s", static_cast<unsigned long long>(cycle), message.c_str()));
}

void RrsScoreboard::set_config(const RrsConfigImage& config) {
  for (int group = 0; group < kGroups; ++group) {
    if (config.history[group] == written_.history[group]) continue;
    history_before_[group] = history_[group];
    history_[group] = config.history[group];
    history_cycle_[group] = last_cycle_;
    history_changed_[group] = true;
  }
  written_ = config;
  config_ = config;
  config_.history = history_;

  // Keep the level tables that a read picked before this write may still use
  const RrsConfigImage& latest = versions_.back();
  const bool levels_changed = latest.tracked != config_.tracked ||
                              latest.retry != config_.retry ||
                              latest.level_word1 != config_.level_word1;
  if (levels_changed) {
    versions_.push_back(config_);
    while (versions_.size() > kVersions) versions_.pop_front();
  } else {
    versions_.back() = config_;
  }

  if (!same_llr_setup(llr_versions_.back().second, config_)) {
    llr_versions_.emplace_back(last_cycle_, config_);
    while (llr_versions_.size() > kLlrVersions) llr_versions_.pop_front();
  }
}

RrsScoreboard::Tracked* RrsScoreboard::find(uint64_t id) {
  for (auto& request : requests_) {
    if (request->id == id) return request.get();
  }
  return nullptr;
}

std::string RrsScoreboard::describe(const Tracked& request) const {
  std::string state = "no prediction left";
  if (!request.options.empty()) {
    const RequestPredictor& predictor = request.options.front().predictor;
    switch (predictor.phase()) {
      case RequestPredictor::Phase::kRead: {
        const ReadPrediction read = predictor.next_read(config_);
        state = read.soft ? format("waiting for soft read k %d", read.soft_index)
                          : format("waiting for hard attempt %d at step %d", read.attempt,
                                   read.step);
        break;
      }
      case RequestPredictor::Phase::kDataOut:
        state = "waiting for its data-out";
        break;
      case RequestPredictor::Phase::kVerdict:
        state = "waiting for its verdict";
        break;
      case RequestPredictor::Phase::kDone:
        state = "predicted " + text(predictor.completion());
        break;
    }
  }
  return format("request tag 0x%02x (die %d, row 0x%06x, accepted at cycle %llu, %s%s)",
                request.request.tag, request.request.die, request.request.row,
                static_cast<unsigned long long>(request.accepted), state.c_str(),
                request.aborted ? ", aborted" : "");
}

// ----------------------------------------------------------------------------
// Requests
// ----------------------------------------------------------------------------
void RrsScoreboard::on_request(uint64_t cycle, const RrsRequest& request) {
  last_cycle_ = cycle;
  ++count_requests_;

  auto tracked = std::make_unique<Tracked>();
  tracked->id = next_id_++;
  tracked->accepted = cycle;
  tracked->request = request;
  tracked->mode = config_.page_type[request.page_type & 15].mode;

  const int group = request.group & 15;
  std::vector<int> steps = {history_[group]};
  if (history_changed_[group] && cycle <= history_cycle_[group] + kHistoryWindow &&
      history_before_[group] != history_[group]) {
    steps.push_back(history_before_[group]);
  }
  std::vector<int> latched;
  for (int step : steps) {
    RrsConfigImage image = config_;
    image.history[group] = step;
    RequestPredictor predictor(image, request);
    const int history_step = predictor.latched().history_step;
    if (std::find(latched.begin(), latched.end(), history_step) != latched.end()) continue;
    latched.push_back(history_step);
    tracked->options.push_back(Option{predictor, predictor.done() ? cycle : 0});
  }

  requests_.push_back(std::move(tracked));
  pump(false);
}

// ----------------------------------------------------------------------------
// Array reads
// ----------------------------------------------------------------------------
bool RrsScoreboard::read_matches(const Option& option, const RrsRequest& request, uint32_t row,
                                 const std::array<int, kLevelEntries>& applied) const {
  if (option.predictor.phase() != RequestPredictor::Phase::kRead) return false;
  if (row != request.row) return false;
  const int base = mode_base(config_.page_type[request.page_type & 15].mode);
  for (auto version = versions_.rbegin(); version != versions_.rend(); ++version) {
    const ReadPrediction read = option.predictor.next_read(*version);
    bool equal = true;
    for (int level = 0; level < kModeLevels && equal; ++level) {
      if (((read.checked >> level) & 1u) && applied[base + level] != read.offsets[level]) {
        equal = false;
      }
    }
    if (equal) return true;
  }
  return false;
}

void RrsScoreboard::on_array_read(uint64_t cycle, int die, uint32_t row,
                                  const std::array<int, kLevelEntries>& applied_offsets) {
  last_cycle_ = cycle;
  ++count_reads_;
  if (die < 0 || die >= kDies) {
    error(cycle, format("array read on die %d", die));
    return;
  }

  // Between CMD.ABORT and its flush the PHY may still accept the confirm of
  // an aborted request's array read, which then belongs to no request
  if (in_abort_flush(cycle)) {
    for (auto& request : requests_) {
      if (!request->aborted || request->request.die != die || request->request.row != row)
        continue;
      bool reading = die_owner_[die] == request->id;
      for (const Option& option : request->options)
        reading |= option.predictor.phase() == RequestPredictor::Phase::kRead;
      if (!reading) continue;
      ++count_abort_reads_;
      if (die_owner_[die] == request->id) die_owner_[die] = 0;
      return;
    }
  }

  // Owned die: only a repeat of the owner's read after a flush is allowed,
  // or, where the bench provokes PHY errors, a read after the owner lost the
  // die to one
  if (die_owner_[die] != 0) {
    Tracked* owner = find(die_owner_[die]);
    if (owner != nullptr && owner->aborted) owner = nullptr;
    if (owner != nullptr && tolerated_ != 0 && !owner->errored) {
      bool waiting = false;
      for (auto& request : requests_) {
        if (request.get() == owner || request->aborted || request->request.die != die) continue;
        for (const Option& option : request->options) {
          waiting |= read_matches(option, request->request, row, applied_offsets);
        }
      }
      if (waiting) {
        owner->errored = true;
        owner = nullptr;
      }
    }
    if (owner != nullptr) {
      const int base = mode_base(owner->mode);
      bool same = row == owner->request.row;
      for (int level = 0; level < kModeLevels && same; ++level) {
        if ((owner->last_read.checked >> level) & 1u) {
          same = applied_offsets[base + level] == owner->last_read.offsets[level];
        }
      }
      if (same) {
        ++count_repeated_reads_;
      } else {
        error(cycle, format("array read of row 0x%06x on die %d while %s owns it", row, die,
                            describe(*owner).c_str()));
      }
      return;
    }
    die_owner_[die] = 0;
  }

  // Requests whose next read this is
  std::vector<Tracked*> candidates;
  for (auto& request : requests_) {
    if (request->aborted || request->errored || request->request.die != die) continue;
    for (const Option& option : request->options) {
      if (read_matches(option, request->request, row, applied_offsets)) {
        candidates.push_back(request.get());
        break;
      }
    }
  }

  if (candidates.empty()) {
    std::string detail;
    for (auto& request : requests_) {
      if (request->aborted || request->request.die != die) continue;
      for (const Option& option : request->options) {
        if (option.predictor.phase() != RequestPredictor::Phase::kRead) continue;
        const ReadPrediction read = option.predictor.next_read(config_);
        const int base = mode_base(request->mode);
        for (int level = 0; level < kModeLevels; ++level) {
          const bool masked = (read.checked >> level) & 1u;
          if (masked && applied_offsets[base + level] != read.offsets[level]) {
            detail += format("; %s expects level %d at %d, applied %d", describe(*request).c_str(),
                             level, read.offsets[level], applied_offsets[base + level]);
            break;
          }
        }
        if (row != request->request.row) {
          detail += format("; %s expects row 0x%06x", describe(*request).c_str(),
                           request->request.row);
        }
        break;
      }
    }
    error(cycle, format("array read of row 0x%06x on die %d matches no waiting request%s", row,
                        die, detail.empty() ? ", none waits" : detail.c_str()));
    return;
  }

  // A soft-buffer holder goes first, then acceptance order
  Tracked* chosen = candidates.front();
  for (Tracked* candidate : candidates) {
    const RequestPredictor& predictor = candidate->options.front().predictor;
    if (predictor.soft_due() && predictor.next_read(config_).position > 0) {
      chosen = candidate;
      break;
    }
  }

  // First attempts on one die start in acceptance order
  const bool first_hard = !chosen->first_read && !chosen->options.front().predictor.soft_due();
  if (first_hard) {
    for (auto& request : requests_) {
      if (request.get() == chosen) break;
      if (request->aborted || request->errored || request->first_read) continue;
      if (request->request.die != die) continue;
      const RequestPredictor& predictor = request->options.front().predictor;
      if (predictor.phase() != RequestPredictor::Phase::kRead || predictor.soft_due()) continue;

      // Where the bench provokes errors, the older one may have ended by
      // DIE_TIMEOUT with its completion still held by the host
      if (tolerated_ != 0) {
        request->errored = true;
        continue;
      }
      error(cycle, format("first read of %s comes before that of the older %s",
                          describe(*chosen).c_str(), describe(*request).c_str()));
      break;
    }
  }

  // Keep the predictions that this read confirms
  std::vector<Option> kept;
  for (Option& option : chosen->options) {
    if (!read_matches(option, chosen->request, row, applied_offsets)) continue;
    if (kept.empty()) check_shared_levels(cycle, die, *chosen, option, applied_offsets);
    chosen->last_read = option.predictor.next_read(config_);
    if (chosen->last_read.soft && chosen->last_read.position == 0) ++count_soft_;
    option.predictor.read_issued();
    kept.push_back(option);
  }
  chosen->options = kept;
  chosen->first_read = true;
  chosen->last_read_cycle = cycle;
  die_owner_[die] = chosen->id;
  pump(false);
}

void RrsScoreboard::check_shared_levels(uint64_t cycle, int die, const Tracked& request,
                                        const Option& option,
                                        const std::array<int, kLevelEntries>& applied) {
  const int base = mode_base(request.mode);
  const ReadPrediction now = option.predictor.next_read(config_);
  const uint16_t shared = static_cast<uint16_t>(now.written & ~now.checked);
  const bool known = die_applied_valid_[die];
  const std::array<int, kLevelEntries> before = die_applied_[die];
  die_applied_[die] = applied;
  die_applied_valid_[die] = true;
  if (shared == 0) return;

  for (int level = 0; level < mode_levels(request.mode); ++level) {
    if (!((shared >> level) & 1u)) continue;
    const int entry = base + level;
    const int start = config_.level(entry).change_start;

    // Offsets this level may have by the level tables a read can use
    std::vector<int> predicted;
    for (const RrsConfigImage& version : versions_) {
      predicted.push_back(option.predictor.next_read(version).offsets[level]);
    }
    const bool as_predicted =
        std::find(predicted.begin(), predicted.end(), applied[entry]) != predicted.end();

    // A masked level of the same template that moved since the die's last
    // read to a value other than 0 (which a restore may have written) proves
    // the template ran, so the shared level must follow it
    bool issued = false;
    for (int other = 0; other < mode_levels(request.mode) && known; ++other) {
      const int other_entry = base + other;
      if (((now.checked >> other) & 1u) && config_.level(other_entry).change_start == start &&
          applied[other_entry] != before[other_entry] && applied[other_entry] != 0) {
        issued = true;
      }
    }

    // Otherwise it may also keep its old offset, or 0 from a restore
    const bool kept_value = !issued && ((known && applied[entry] == before[entry]) ||
                                        applied[entry] == 0 || !known);
    if (!as_predicted && !kept_value) {
      error(cycle, format("array read of %s: level %d, sharing a template with a masked level, "
                          "applied %d, expected %d",
                          describe(request).c_str(), level, applied[entry], predicted.back()));
    }
  }
}

// ----------------------------------------------------------------------------
// Data-outs
// ----------------------------------------------------------------------------
void RrsScoreboard::on_data_out(uint64_t cycle, int die, uint32_t row, uint32_t column,
                                const std::vector<uint64_t>& raw_beats, bool complete) {
  last_cycle_ = cycle;
  Tracked* owner = die >= 0 && die < kDies ? find(die_owner_[die]) : nullptr;
  if (owner == nullptr) {
    // A burst cut by an abort may be reported after its request completed
    if (complete) error(cycle, format("data-out of row 0x%06x on die %d with no owner", row, die));
    return;
  }

  const RrsRequest& request = owner->request;
  if (row != request.row || column != request.column) {
    error(cycle, format("data-out of row 0x%06x column 0x%04x for %s, expected column 0x%04x", row,
                        column, describe(*owner).c_str(), request.column));
  }
  if (complete && static_cast<int>(raw_beats.size()) != request.beats &&
      !((tolerated_ >> kStatusPhyLength) & 1u)) {
    error(cycle, format("data-out of %zu beats for %s", raw_beats.size(),
                        describe(*owner).c_str()));
  }

  bool delivering = false;
  for (const Option& option : owner->options) delivering |= option.predictor.delivering();

  if (!complete) {
    // The data-out runs again unless the delivery has started on the stream
    if (delivering && !raw_beats.empty()) {
      auto record = std::make_unique<DataOut>();
      record->cycle = cycle;
      record->request = owner->id;
      record->cut = true;
      record->soft = owner->last_read.soft;
      for (const RrsConfigImage& image : llr_candidates(cycle, raw_beats.size())) {
        RequestPredictor copy = owner->options.front().predictor;
        copy.data_out(image, raw_beats);
        record->expected.push_back(copy.delivery());
        record->soft_raw = copy.soft_raw();
      }
      data_outs_.push_back(std::move(record));
    }
    if (owner->aborted) die_owner_[die] = 0;
    pump(false);
    return;
  }

  const std::vector<RrsConfigImage> candidates = llr_candidates(cycle, raw_beats.size());
  auto record = std::make_unique<DataOut>();
  record->cycle = cycle;
  record->request = owner->id;
  record->soft = owner->last_read.soft;
  if (delivering && !owner->options.empty()) {
    for (size_t index = 0; index + 1 < candidates.size(); ++index) {
      RequestPredictor copy = owner->options.front().predictor;
      copy.data_out(candidates[index], raw_beats);
      record->expected.push_back(copy.delivery());
    }
  }

  std::vector<Option> kept;
  for (Option& option : owner->options) {
    if (option.predictor.phase() != RequestPredictor::Phase::kDataOut) continue;
    option.predictor.data_out(candidates.back(), raw_beats);
    kept.push_back(option);
  }
  if (kept.empty()) {
    error(cycle, format("unexpected data-out for %s", describe(*owner).c_str()));
  } else {
    owner->options = kept;
  }
  if (delivering && !kept.empty()) {
    record->expected.push_back(kept.front().predictor.delivery());
    record->soft_raw = kept.front().predictor.soft_raw();
    data_outs_.push_back(std::move(record));
  }
  die_owner_[die] = 0;
  pump(false);
}

// ----------------------------------------------------------------------------
// LLR stream
// ----------------------------------------------------------------------------
void RrsScoreboard::on_llr_beat(uint64_t cycle, int tag, const std::array<int, kBeatCells>& llrs,
                                bool last, bool aborted) {
  last_cycle_ = cycle;
  if (!open_delivery_) {
    open_delivery_ = std::make_unique<Delivery>();
    open_delivery_->first_cycle = cycle;
    open_delivery_->tag = tag;
    ++count_deliveries_;
    if (reserved_.count(tag) != 0) {
      error(cycle, format("delivery takes tag %d, still reserved by a delivery with no verdict",
                          tag));
    }
    reserved_[tag] = Reservation{};
  } else if (tag != open_delivery_->tag) {
    error(cycle, format("tag changes from %d to %d within a delivery", open_delivery_->tag, tag));
  }
  if (aborted && !last) error(cycle, "llr_aborted without llr_last");

  open_delivery_->beats.push_back(llrs);
  if (!last) return;

  open_delivery_->last_cycle = cycle;
  open_delivery_->aborted = aborted;
  Reservation& reservation = reserved_[open_delivery_->tag];
  reservation.complete = true;
  reservation.end = cycle;
  if (aborted) ++count_aborted_deliveries_;
  deliveries_.push_back(std::move(open_delivery_));
  pump(false);
}

std::vector<RrsConfigImage> RrsScoreboard::llr_candidates(uint64_t cycle, size_t beats) const {
  // Oldest first, the current setup last
  const uint64_t span = kDoutWindow + 4 * static_cast<uint64_t>(beats);
  const uint64_t earliest = cycle > span ? cycle - span : 0;
  std::vector<RrsConfigImage> candidates;
  for (size_t index = 0; index < llr_versions_.size(); ++index) {
    const bool last = index + 1 == llr_versions_.size();
    if (!last && llr_versions_[index + 1].first < earliest) continue;
    candidates.push_back(last ? config_ : llr_versions_[index].second);
  }
  return candidates;
}

void RrsScoreboard::check_delivery(const DataOut& record, const Delivery& delivery) {
  // Compare with the LLR setup that fits best
  size_t best = 0;
  size_t best_count = SIZE_MAX;
  const size_t compared = delivery.aborted ? delivery.beats.size() - 1 : delivery.beats.size();
  for (size_t index = 0; index < record.expected.size(); ++index) {
    const auto& expected = record.expected[index];
    size_t count = expected.size() == compared || delivery.aborted ? 0 : 1;
    for (size_t beat = 0; beat < std::min(compared, expected.size()); ++beat) {
      count += delivery.beats[beat] != expected[beat] ? 1 : 0;
    }
    if (count <= best_count) {
      best = index;
      best_count = count;
    }
  }
  static const std::vector<BeatLlrs> kNone;
  const std::vector<BeatLlrs>& expected_beats =
      record.expected.empty() ? kNone : record.expected[best];

  const size_t sent = delivery.beats.size();
  const size_t data = delivery.aborted ? sent - 1 : sent;
  const uint64_t cycle = delivery.last_cycle;
  Tracked* owner = find(record.request);
  const std::string who = owner != nullptr ? describe(*owner) : "an ended request";

  if (!delivery.aborted && sent != expected_beats.size()) {
    error(cycle, format("delivery with tag %d of %s has %zu beats, expected %zu", delivery.tag,
                        who.c_str(), sent, expected_beats.size()));
  }
  if (delivery.aborted && data > expected_beats.size()) {
    error(cycle, format("cut delivery with tag %d of %s has %zu data beats, the data-out %zu",
                        delivery.tag, who.c_str(), data, expected_beats.size()));
  }

  int reported = 0;
  for (size_t beat = 0; beat < std::min(data, expected_beats.size()) && reported < 4; ++beat) {
    for (int cell = 0; cell < kBeatCells; ++cell) {
      if (delivery.beats[beat][cell] == expected_beats[beat][cell]) continue;
      std::string bits;
      if (record.soft) {
        bits = ", soft reads k 0 to 6 gave";
        for (const auto& read : record.soft_raw) {
          const uint64_t word = beat < read.size() ? read[beat] : 0;
          bits += format(" %d", static_cast<int>((word >> cell) & 1u));
        }
      }
      error(cycle, format("delivery with tag %d of %s: beat %zu cell %d LLR %d, expected %d%s",
                          delivery.tag, who.c_str(), beat, cell, delivery.beats[beat][cell],
                          expected_beats[beat][cell], bits.c_str()));
      ++reported;
      break;
    }
  }

  if (delivery.aborted) {
    const BeatLlrs& closing = delivery.beats.back();
    if (std::any_of(closing.begin(), closing.end(), [](int value) { return value != 0; })) {
      error(cycle, format("closing beat of cut delivery with tag %d carries LLRs", delivery.tag));
    }
  }
}

bool RrsScoreboard::pair_deliveries() {
  bool progress = false;
  while (!data_outs_.empty() && !deliveries_.empty()) {
    DataOut& data_out = *data_outs_.front();
    Delivery& delivery = *deliveries_.front();
    Tracked* owner = find(data_out.request);

    // Data-outs that never reached the stream: cut before a beat was taken,
    // or ended by an abort before the first beat left
    const bool abandoned_cut = data_out.cut && !delivery.aborted;
    const bool abandoned_abort = abort_seen_ && data_out.cycle <= last_abort_ + kAbortIdle &&
                                 delivery.first_cycle > last_abort_ + kAbortIdle;
    if (abandoned_cut || abandoned_abort) {
      data_outs_.pop_front();
      progress = true;
      continue;
    }

    check_delivery(data_out, delivery);
    Reservation& reservation = reserved_[delivery.tag];
    reservation.request = data_out.request;
    reservation.paired = true;
    reservation.cut = delivery.aborted;
    if (owner != nullptr) {
      if (delivery.aborted) owner->cut = true;
      owner->delivery_tag = delivery.tag;
      owner->delivery_paired = true;
      owner->delivery_end = delivery.last_cycle;
    }
    data_outs_.pop_front();
    deliveries_.pop_front();
    progress = true;
  }
  return progress;
}

// ----------------------------------------------------------------------------
// Verdicts
// ----------------------------------------------------------------------------
void RrsScoreboard::on_verdict(uint64_t cycle, int tag, bool pass, uint16_t info) {
  last_cycle_ = cycle;
  verdicts_.push_back(std::make_unique<Verdict>(Verdict{cycle, tag, pass, info}));
  pump(false);
}

bool RrsScoreboard::apply_verdicts() {
  bool progress = false;
  while (!verdicts_.empty()) {
    const Verdict verdict = *verdicts_.front();
    auto found = reserved_.find(verdict.tag);

    // Stray: no delivery holds the tag, or its last beat is not sent
    if (found == reserved_.end() || !found->second.complete) {
      ++count_stray_;
      verdicts_.pop_front();
      progress = true;
      continue;
    }
    if (!found->second.paired) break;

    const Reservation reservation = found->second;
    reserved_.erase(found);
    verdicts_.pop_front();
    progress = true;

    Tracked* owner = find(reservation.request);
    bool waiting = false;
    if (owner != nullptr && !owner->aborted && !owner->cut && !reservation.cut &&
        owner->delivery_tag == verdict.tag) {
      for (const Option& option : owner->options) {
        waiting |= option.predictor.phase() == RequestPredictor::Phase::kVerdict;
      }
    }
    if (!waiting) {
      // A verdict from CMD.ABORT to its flush for a request that waited for
      // it frees its tag, and the ABORTED completion may carry its info
      const bool meets_abort = owner != nullptr && owner->aborted && !owner->cut &&
                               !reservation.cut && owner->delivery_tag == verdict.tag &&
                               verdict.cycle >= owner->abort_cycle &&
                               owner->abort_cycle == last_abort_ && in_abort_flush(verdict.cycle);
      if (meets_abort) {
        bool verdict_due = false;
        for (const Option& option : owner->options)
          verdict_due |= option.predictor.phase() == RequestPredictor::Phase::kVerdict;
        if (verdict_due) owner->abort_infos.push_back(verdict.info);
      }
      ++count_late_;
      continue;
    }
    ++count_matched_;
    verdict_matched(verdict.cycle, *owner, verdict, reservation.end);
  }
  return progress;
}

void RrsScoreboard::verdict_matched(uint64_t cycle, Tracked& request, const Verdict& verdict,
                                    uint64_t delivery_end) {
  // The delivery ends in its llr_last cycle, and a verdict up to
  // VERDICT_TIMEOUT cycles after it is matched, also where it meets the expiry
  const uint64_t timeout = config_.verdict_timeout;
  const uint64_t delay = verdict.cycle - delivery_end;
  const bool timed_out = timeout != 0 && delay > timeout;

  request.verdict_cycle = cycle;
  request.verdict_seen = true;
  request.info_before =
      request.options.empty() ? 0 : request.options.front().predictor.last_info();

  std::vector<Option> next;
  HistoryWrite history;
  for (Option& option : request.options) {
    if (option.predictor.phase() != RequestPredictor::Phase::kVerdict) {
      next.push_back(option);
      continue;
    }
    if (timed_out) {
      Option expired = option;
      expired.predictor.end(kStatusVerdictTimeout);
      expired.final_cycle = delivery_end + timeout;
      next.push_back(expired);
    } else {
      option.predictor.verdict(verdict.pass, verdict.info);
      if (option.predictor.done()) option.final_cycle = cycle;
      if (option.predictor.history_write().valid) history = option.predictor.history_write();
      next.push_back(option);
    }
  }
  request.options = next;
  request.delivery_paired = false;
  if (history.valid) history_written(cycle, history.group, history.step);
}

void RrsScoreboard::history_written(uint64_t cycle, int group, int step) {
  ++count_history_writes_;
  history_before_[group] = history_[group];
  history_[group] = step;
  history_cycle_[group] = cycle;
  history_changed_[group] = true;
  config_.history[group] = step;

  // Requests accepted after the verdict but registered before it was seen
  for (auto& request : requests_) {
    const bool same_group = (request->request.group & 15) == group;
    if (request->first_read || request->accepted < cycle || !same_group) continue;
    RrsConfigImage image = config_;
    RequestPredictor predictor(image, request->request);
    bool present = false;
    for (const Option& option : request->options) {
      present |= option.predictor.latched().history_step == predictor.latched().history_step;
    }
    if (!present) request->options.push_back(Option{predictor, predictor.done() ? cycle : 0});
  }
}

void RrsScoreboard::on_history_read(uint64_t cycle, int group, int value) {
  last_cycle_ = cycle;
  if (group < 0 || group >= kGroups) return;
  if (value == history_[group]) return;
  if (history_changed_[group] && cycle <= history_cycle_[group] + kHistoryWindow &&
      value == history_before_[group]) {
    return;
  }
  error(cycle, format("HISTORY of group %d reads %d, expected %d", group, value, history_[group]));
}

// ----------------------------------------------------------------------------
// Completions
// ----------------------------------------------------------------------------
void RrsScoreboard::on_completion(uint64_t cycle, const RrsCompletion& completion) {
  last_cycle_ = cycle;
  completions_.emplace_back(cycle, completion);
  pump(false);
}

bool RrsScoreboard::completion_fits(const Tracked& request, uint64_t cycle,
                                    const RrsCompletion& completion, std::string& why) const {
  for (const Option& option : request.options) {
    const RequestPredictor& predictor = option.predictor;

    // Fields as they stand, and one read further when that read may have
    // been picked without reaching its array read
    std::vector<RrsCompletion> states;
    if (predictor.done()) {
      states.push_back(predictor.completion());
    } else {
      RrsCompletion now{request.request.tag, completion.status, predictor.attempts_started(),
                        predictor.last_step(), predictor.soft_started(), predictor.last_info()};
      states.push_back(now);
      if (predictor.phase() == RequestPredictor::Phase::kRead) {
        const ReadPrediction read = predictor.next_read(config_);
        RrsCompletion ahead = now;
        if (read.soft) {
          ahead.soft_started = true;
        } else {
          ahead.attempts = read.attempt + 1;
          ahead.step = read.step;
        }
        states.push_back(ahead);
      }
    }

    // Predicted outcome, unless the request lost its die to a PHY error
    if (predictor.done() && completion == predictor.completion() && !request.errored) return true;

    // Aborted: anything not posted before the abort. A verdict in the abort
    // window may or may not have set the info field.
    bool allowed = false;
    bool any_info = false;
    if (completion.status == kStatusAborted && request.aborted) {
      const bool invalid = predictor.done() && predictor.completion().status == kStatusInvalid;
      allowed = !predictor.done() ||
                (!invalid && option.final_cycle + kAbortWindow >= request.abort_cycle);
      any_info = predictor.done();
    }

    // Errors that the bench provokes
    if (!predictor.done() && environment_status(completion.status) &&
        ((tolerated_ >> completion.status) & 1u)) {
      allowed = true;
    }

    // Verdict timeout with no verdict yet
    if (!predictor.done() && completion.status == kStatusVerdictTimeout &&
        predictor.phase() == RequestPredictor::Phase::kVerdict && request.delivery_paired &&
        config_.verdict_timeout != 0 &&
        cycle > request.delivery_end + config_.verdict_timeout) {
      allowed = true;
    }

    if (allowed) {
      // A verdict meeting CMD.ABORT may or may not have set the info field
      const bool abort_info = completion.status == kStatusAborted && request.aborted &&
                              std::find(request.abort_infos.begin(), request.abort_infos.end(),
                                        completion.info) != request.abort_infos.end();
      for (RrsCompletion state : states) {
        state.status = completion.status;
        if (any_info || abort_info) state.info = completion.info;
        if (completion == state) return true;
      }
    }
    for (const RrsCompletion& state : states) {
      if (!why.empty()) why += " or ";
      why += predictor.done() ? text(state) : "running with " + text(state);
    }
  }
  return false;
}

void RrsScoreboard::retire(Tracked& request) {
  ++count_completions_;
  const int die = request.request.die;
  if (die >= 0 && die < kDies && die_owner_[die] == request.id) die_owner_[die] = 0;
  for (auto it = requests_.begin(); it != requests_.end(); ++it) {
    if (it->get() == &request) {
      requests_.erase(it);
      return;
    }
  }
}

bool RrsScoreboard::match_completions(bool force) {
  bool progress = false;
  const bool settling = !verdicts_.empty() || !deliveries_.empty();

  for (size_t index = 0; index < completions_.size();) {
    const uint64_t seen = completions_[index].first;
    const RrsCompletion completion = completions_[index].second;

    std::vector<Tracked*> candidates;
    for (auto& request : requests_) {
      if (request->request.tag == completion.tag) candidates.push_back(request.get());
    }
    if (candidates.empty()) {
      error(seen, "completion " + text(completion) + " matches no running request");
      completions_.erase(completions_.begin() + static_cast<long>(index));
      progress = true;
      continue;
    }

    std::string why;
    Tracked* fit = nullptr;
    for (Tracked* candidate : candidates) {
      if (completion_fits(*candidate, seen, completion, why)) {
        fit = candidate;
        break;
      }
    }
    if (fit == nullptr && settling && !force) {
      ++index;
      continue;
    }
    if (fit == nullptr) {
      error(seen, format("completion %s of %s, expected %s", text(completion).c_str(),
                         describe(*candidates.front()).c_str(), why.c_str()));
      fit = candidates.front();
    }
    retire(*fit);
    completions_.erase(completions_.begin() + static_cast<long>(index));
    progress = true;
  }
  return progress;
}

// ----------------------------------------------------------------------------
// Abort, reset and end of test
// ----------------------------------------------------------------------------
void RrsScoreboard::on_abort(uint64_t cycle) {
  last_cycle_ = cycle;
  pump(false);
  abort_seen_ = true;
  abort_flushed_ = false;
  last_abort_ = cycle;
  for (auto& request : requests_) {
    if (request->aborted) continue;
    request->aborted = true;
    request->abort_cycle = cycle;
    // A verdict in the abort's cycle was matched before the abort was seen
    if (request->verdict_seen && request->verdict_cycle >= cycle)
      request->abort_infos.push_back(request->info_before);
  }
  pump(false);
}

void RrsScoreboard::on_abort_flush(uint64_t cycle) {
  last_cycle_ = cycle;
  if (!abort_seen_ || abort_flushed_) return;
  abort_flushed_ = true;
  abort_flush_ = cycle;
}

bool RrsScoreboard::in_abort_flush(uint64_t cycle) const {
  if (!abort_seen_ || cycle < last_abort_) return false;
  return abort_flushed_ ? cycle <= abort_flush_ : cycle <= last_abort_ + kAbortFlush;
}

void RrsScoreboard::on_reset(uint64_t cycle) {
  last_cycle_ = cycle;
  config_ = RrsConfigImage{};
  written_ = config_;
  versions_.clear();
  versions_.push_back(config_);
  llr_versions_.clear();
  llr_versions_.emplace_back(cycle, config_);
  history_ = {};
  history_before_ = {};
  history_cycle_ = {};
  history_changed_ = {};
  requests_.clear();
  data_outs_.clear();
  deliveries_.clear();
  open_delivery_.reset();
  verdicts_.clear();
  completions_.clear();
  reserved_.clear();
  die_owner_ = {};
  abort_seen_ = false;
  abort_flushed_ = false;
  abort_flush_ = 0;
  last_abort_ = 0;
}

void RrsScoreboard::pump(bool force) {
  bool progress = true;
  while (progress) {
    progress = pair_deliveries();
    progress |= apply_verdicts();
    progress |= match_completions(false);
  }
  if (force) match_completions(true);
}

void RrsScoreboard::finish() {
  pump(true);
  const uint64_t cycle = last_cycle_;

  if (open_delivery_) {
    error(cycle, format("delivery with tag %d never sent its last beat", open_delivery_->tag));
  }
  for (const auto& delivery : deliveries_) {
    error(cycle, format("delivery with tag %d from cycle %llu matches no data-out", delivery->tag,
                        static_cast<unsigned long long>(delivery->first_cycle)));
  }
  for (const auto& data_out : data_outs_) {
    Tracked* owner = find(data_out->request);
    if (data_out->cut || owner == nullptr || owner->aborted) continue;
    error(cycle, format("data-out at cycle %llu of %s never reached the LLR stream",
                        static_cast<unsigned long long>(data_out->cycle),
                        describe(*owner).c_str()));
  }
  for (const auto& verdict : verdicts_) {
    error(cycle, format("verdict with tag %d at cycle %llu was never applied", verdict->tag,
                        static_cast<unsigned long long>(verdict->cycle)));
  }
  for (const auto& [tag, reservation] : reserved_) {
    error(cycle, format("delivery with tag %d got no verdict", tag));
  }
  for (const auto& request : requests_) {
    error(cycle, describe(*request) + " never completed");
  }
  requests_.clear();
  data_outs_.clear();
  deliveries_.clear();
  verdicts_.clear();
  reserved_.clear();
}

bool RrsScoreboard::idle() const {
  return requests_.empty() && data_outs_.empty() && deliveries_.empty() && !open_delivery_ &&
         verdicts_.empty() && completions_.empty();
}

size_t RrsScoreboard::running() const { return requests_.size(); }

}  // namespace tb::rrs
