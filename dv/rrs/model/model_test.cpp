// ============================================================================
// model_test.cpp
// Self-test of the sequencer model, and its vector front end
// ============================================================================

#include "ryg_rrs_model.h"
#include "rrs_scoreboard.h"

#include <cstdio>
#include <cstring>
#include <iostream>
#include <sstream>
#include <string>

using namespace tb::rrs;

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const char* name) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", name);
  }
}

template <typename T>
void check_equal(T observed, T expected, const char* name) {
  ++checks;
  if (!(observed == expected)) {
    ++failures;
    std::printf("FAIL %s: got %lld, expected %lld\n", name, static_cast<long long>(observed),
                static_cast<long long>(expected));
  }
}

void check_offsets(const ModeOffsets& observed, std::initializer_list<int> expected,
                   const char* name) {
  int level = 0;
  for (int value : expected) {
    char label[96];
    std::snprintf(label, sizeof label, "%s level %d", name, level);
    check_equal(observed[level], value, label);
    ++level;
  }
}

// ----------------------------------------------------------------------------
// Table helpers
// ----------------------------------------------------------------------------
uint32_t level_word1(int min_offset, int max_offset) {
  return (static_cast<uint32_t>(min_offset & 0xFF) << 8) |
         (static_cast<uint32_t>(max_offset & 0xFF) << 16);
}

void set_level(RrsConfigImage& cfg, int entry, int change_start, int min_offset, int max_offset) {
  cfg.level_word0[entry] = static_cast<uint32_t>(change_start) | (1u << 20);
  cfg.level_word1[entry] = level_word1(min_offset, max_offset);
}

// TLC, page type 1 with levels 1 and 5, group 3, four retry steps
RrsConfigImage base_config() {
  RrsConfigImage cfg;
  cfg.die_last = 3;
  cfg.retry_steps = 4;
  cfg.hard_llr = 9;
  for (int level = 0; level < 7; ++level) set_level(cfg, 4 + level, 10 + level, -40, 40);
  cfg.page_type[1] = PageType{kModeTlc, 0x0022};
  for (int level = 0; level < kModeLevels; ++level) {
    cfg.tracked[3][level] = static_cast<int8_t>(level - 4);
    for (int step = 0; step < kRetryStepsMax; ++step) {
      cfg.retry[step][level] = static_cast<int8_t>(step * 2 - 3);
    }
  }
  cfg.soft_step[2] = 5;
  cfg.scale[2] = 1;
  cfg.llr_table[2] = {6, 10, 14, 40, -8, -12, -20, -30};
  return cfg;
}

RrsRequest base_request() {
  RrsRequest req;
  req.tag = 0x5A;
  req.die = 2;
  req.row = 0x012345;
  req.column = 0x80;
  req.beats = 2;
  req.page_type = 1;
  req.group = 3;
  req.llr_table = 2;
  req.hard_limit = 3;
  req.soft_enable = false;
  return req;
}

// ----------------------------------------------------------------------------
// Scaling and tables
// ----------------------------------------------------------------------------
void test_scaling() {
  check_equal(scale_llr(100, 3), 13, "100 >> 3 rounds up");
  check_equal(scale_llr(-100, 3), -13, "-100 >> 3 rounds away");
  check_equal(scale_llr(92, 3), 12, "11.5 rounds to 12");
  check_equal(scale_llr(-92, 3), -12, "-11.5 rounds to -12");
  check_equal(scale_llr(91, 3), 11, "11.375 rounds to 11");
  check_equal(scale_llr(4, 3), 1, "0.5 rounds to 1");
  check_equal(scale_llr(-4, 3), -1, "-0.5 rounds to -1");
  check_equal(scale_llr(3, 3), 0, "0.375 rounds to 0");
  check_equal(scale_llr(1000, 3), 15, "positive clamp");
  check_equal(scale_llr(-32768, 0), -15, "negative clamp");
  check_equal(scale_llr(7, 0), 7, "scale 0");
  check_equal(scale_llr(16384, 15), 1, "half at scale 15");
  check_equal(scale_llr(16383, 15), 0, "below half at scale 15");
  check_equal(scale_llr(-32768, 15), -1, "most negative at scale 15");
  check_equal(scale_llr(0, 9), 0, "zero");

  check_equal<int>(saturating_negate(INT16_MIN), 32767, "negation saturates");
  check_equal<int>(saturating_negate(32767), -32767, "negation of maximum");
  check_equal<int>(saturating_negate(0), 0, "negation of zero");

  RrsConfigImage cfg;
  cfg.llr_table[1] = {5, 3, 7, 11, -2, -4, -6, -9};
  const auto plain = scaled_table(cfg, 1);
  const int expected_plain[kSoftReads] = {2, 4, 6, 5, 3, 7, 11};
  for (int index = 0; index < kSoftReads; ++index) {
    check_equal(plain[index], expected_plain[index], "table at scale 0");
  }

  cfg.llr_table[1][0] = 12;
  cfg.llr_table[1][7] = -3;
  check_equal(scaled_table(cfg, 1)[3], 3, "delta 0 takes the smaller side");

  cfg.llr_table[0].fill(INT16_MIN);
  const auto lowest = scaled_table(cfg, 0);
  const int expected_lowest[kSoftReads] = {15, 15, 15, -15, -15, -15, -15};
  for (int index = 0; index < kSoftReads; ++index) {
    check_equal(lowest[index], expected_lowest[index], "table of -32768");
  }

  cfg.llr_table[3].fill(INT16_MAX);
  cfg.scale[3] = 12;
  const auto highest = scaled_table(cfg, 3);
  const int expected_highest[kSoftReads] = {-8, -8, -8, -8, 8, 8, 8};
  for (int index = 0; index < kSoftReads; ++index) {
    check_equal(highest[index], expected_highest[index], "table of 32767 at scale 12");
  }
}

// ----------------------------------------------------------------------------
// Soft state
// ----------------------------------------------------------------------------
struct CombineCase {
  std::array<int, kSoftReads> bits;
  int centre;
  int delta;
  bool noisy;
  const char* name;
};

void test_combine() {
  const CombineCase cases[] = {
      {{0, 0, 0, 0, 0, 0, 0}, 0, 0, false, "all zero"},
      {{1, 1, 1, 1, 1, 1, 1}, 1, 0, false, "all one"},
      {{1, 1, 1, 0, 0, 0, 0}, 0, 3, false, "three below"},
      {{0, 1, 1, 0, 0, 0, 0}, 0, 2, false, "two below"},
      {{0, 0, 0, 0, 1, 1, 1}, 0, -3, false, "three above"},
      {{0, 0, 0, 0, 1, 0, 0}, 0, -1, false, "one above"},
      {{0, 0, 1, 0, 1, 0, 0}, 0, 1, true, "both sides"},
      {{1, 0, 0, 0, 0, 0, 0}, 0, 1, false, "far below only"},
      {{0, 0, 0, 1, 0, 0, 0}, 1, 1, true, "centre alone"},
      {{0, 0, 0, 0, 0, 0, 1}, 0, -1, false, "read 6 alone"},
      {{1, 1, 1, 1, 1, 1, 0}, 1, -1, false, "read 6 alone, centre 1"},
      {{1, 0, 0, 0, 0, 0, 1}, 0, 1, true, "read 6 against below"},
      {{0, 0, 0, 1, 1, 1, 1}, 1, 3, false, "three below, centre 1"},
  };
  for (const CombineCase& item : cases) {
    const SoftCell cell = soft_combine(item.bits);
    check_equal(cell.centre, item.centre, item.name);
    check(cell.noisy == item.noisy, item.name);
    if (!item.noisy) check_equal(cell.delta, item.delta, item.name);
  }

  // Noisy stays noisy
  SoftCell cell{0, 0, true};
  cell = soft_update(cell, 1, 1);
  check(cell.noisy, "noisy is kept");

  // Channel LLRs from a table of distinct values
  const std::array<int, kSoftReads> scaled = {2, 4, 6, 5, 3, 7, 11};
  check_equal(soft_channel_llr(scaled, SoftCell{0, 3, false}), 11, "c 0 d 3");
  check_equal(soft_channel_llr(scaled, SoftCell{1, 3, false}), -11, "c 1 d 3");
  check_equal(soft_channel_llr(scaled, SoftCell{0, -2, false}), 4, "c 0 d -2");
  check_equal(soft_channel_llr(scaled, SoftCell{1, 0, false}), -5, "c 1 d 0");
  check_equal(soft_channel_llr(scaled, SoftCell{1, 2, true}), 0, "noisy cell");

  const BeatLlrs hard = hard_llrs(0x5, 7);
  check_equal(hard[0], -7, "hard bit 1");
  check_equal(hard[1], 7, "hard bit 0");
  check_equal(hard[2], -7, "hard bit 1 again");
  check_equal(hard[63], 7, "hard top cell");
}

// ----------------------------------------------------------------------------
// Offsets
// ----------------------------------------------------------------------------
void test_offsets() {
  RrsConfigImage cfg;
  set_level(cfg, 4, 10, -20, 20);
  set_level(cfg, 5, 20, -5, 5);
  set_level(cfg, 6, 10, -128, 127);
  set_level(cfg, 7, 30, -128, 127);
  set_level(cfg, 8, 20, -20, 20);
  set_level(cfg, 9, 40, -20, 20);
  set_level(cfg, 10, 50, -20, 20);
  cfg.tracked[2] = {-5, 3, 127, -128, 18, 0, 0};
  cfg.retry[4] = {2, 0, 127, -128, 4, 0, 0};

  // Hard: sums are exact, then clamped
  check_offsets(read_offsets(cfg, 2, kModeTlc, 4, -1, 4), {-3, 3, 127, -128, 20, 0, 0},
                "hard step 4");

  // Soft with step 4: wide levels clamp the centre to [min + 12, max - 12]
  check_offsets(read_offsets(cfg, 2, kModeTlc, 4, 0, 4), {-15, -5, 103, -128, -4, -12, -12},
                "soft k 0");
  check_offsets(read_offsets(cfg, 2, kModeTlc, 4, 3, 4), {-3, 3, 115, -116, 8, 0, 0},
                "soft k 3");
  check_offsets(read_offsets(cfg, 2, kModeTlc, 4, 6, 4), {9, 5, 127, -104, 20, 12, 12},
                "soft k 6");

  // Level 1 is narrow (10 < 24), so each read is clamped on its own
  check_equal(read_offsets(cfg, 2, kModeTlc, 4, 5, 4)[1], 5, "narrow level clamps high");
  check_equal(read_offsets(cfg, 2, kModeTlc, 4, 2, 4)[1], -1, "narrow level inside range");

  // Levels sharing a template
  check_equal<int>(written_levels(cfg, kModeTlc, 0x0009), 0x000D, "level 2 shares with level 0");
  check_equal<int>(written_levels(cfg, kModeTlc, 0x0002), 0x0012, "level 4 shares with level 1");
  check_equal<int>(written_levels(cfg, kModeTlc, 0x0080), 0x0000, "mask above the mode");
  check_equal<int>(written_levels(cfg, kModeSlc, 0x0001), 0x0001, "SLC level");

  check_equal(clamp_offset(300, -128, 127), 127, "clamp high");
  check_equal(clamp_offset(-300, -128, 127), -128, "clamp low");
}

// ----------------------------------------------------------------------------
// Descriptor check, latch and register decode
// ----------------------------------------------------------------------------
void test_descriptor() {
  const RrsConfigImage cfg = base_config();
  RrsRequest req = base_request();
  check(descriptor_valid(cfg, req), "base request valid");

  RrsConfigImage narrow = cfg;
  narrow.die_last = 1;
  check(!descriptor_valid(narrow, req), "die above DIE_LAST");

  req.beats = 0;
  check(!descriptor_valid(cfg, req), "zero beats");
  req.beats = 641;
  check(!descriptor_valid(cfg, req), "641 beats");
  req.beats = 640;
  check(descriptor_valid(cfg, req), "640 beats");
  req = base_request();

  RrsConfigImage masked = cfg;
  masked.page_type[1].level_mask = 0x0080;
  check(!descriptor_valid(masked, req), "mask above the mode only");

  RrsConfigImage no_steps = cfg;
  no_steps.retry_steps = 0;
  check(!descriptor_valid(no_steps, req), "no retry steps");
  no_steps.retry_steps = 33;
  check(!descriptor_valid(no_steps, req), "33 retry steps");
  req.hard_limit = 0;
  req.soft_enable = true;
  check(descriptor_valid(no_steps, req), "soft only needs no steps");

  req.soft_enable = false;
  check(!descriptor_valid(cfg, req), "nothing to do");

  req = base_request();
  req.soft_enable = true;
  req.llr_table = 1;
  check(!descriptor_valid(cfg, req), "soft step 0");
  req.llr_table = 2;
  check(descriptor_valid(cfg, req), "soft step 5");

  // Latched history and soft range
  RrsConfigImage history = cfg;
  history.history[3] = 5;
  check_equal(latch(history, req).history_step, 0, "history beyond RETRY_STEPS");
  history.history[3] = 3;
  check_equal(latch(history, req).history_step, 3, "history kept");
  check(!latch(history, req).soft_range, "range 80 fits step 5");
  set_level(history, 5, 10, -12, 17);
  check(latch(history, req).soft_range, "range 29 is below 30");
  set_level(history, 5, 10, -12, 18);
  check(!latch(history, req).soft_range, "range 30 fits");
  set_level(history, 8, 10, -1, 1);
  check(history.level(8).max_offset == 1, "level decode");
  check(!latch(history, req).soft_range, "unmasked narrow level ignored");
}

void test_registers() {
  RrsConfigImage cfg;
  check(cfg.apply_write(0x001C, 0x7F1F2D13u), "CFG write");
  check_equal(cfg.die_last, 3, "DIE_LAST");
  check(cfg.history_enable, "HISTORY");
  check_equal(cfg.retry_steps, 0x2D, "RETRY_STEPS");
  check_equal(cfg.restore_modes, 0xF, "RESTORE_MODES");
  check_equal(cfg.poll_start, 0x7F, "POLL_START");

  check(cfg.apply_write(0x0034, 0x0000A5C3u), "STATUS_BITS write");
  check_equal(cfg.ready_mask, 0xC3, "ready mask");
  check_equal(cfg.fail_mask, 0xA5, "fail mask");
  check(cfg.apply_write(0x0030, 0xFFFFFFFFu), "VERDICT_TIMEOUT write");
  check_equal<uint32_t>(cfg.verdict_timeout, 0xFFFFFFu, "VERDICT_TIMEOUT width");

  check(cfg.apply_write(0x008C, 0x00000F07u), "LLR_CFG 3");
  check_equal(cfg.soft_step[3], 7, "soft step");
  check_equal(cfg.scale[3], 15, "scale");
  check(cfg.apply_write(0x0100 + 0x20 * 2 + 4 * 7, 0x00008000u), "LLR table write");
  check_equal<int>(cfg.llr_table[2][7], -32768, "LLR entry sign");

  check(cfg.apply_write(0x0180 + 4 * 15, 0xFFFFFFFFu), "HISTORY write");
  check_equal(cfg.history[15], 31, "HISTORY width");
  check(cfg.apply_write(0x01C0 + 4 * 9, 0xFFFF0002u), "PAGE_TYPE write");
  check_equal(cfg.page_type[9].mode, 2, "page mode");
  check_equal<int>(cfg.page_type[9].level_mask, 0x7FFF, "page mask");

  check(cfg.apply_write(0x0400 + 8 * 25 + 4, 0x14EC00u), "LEVEL word 1");
  check_equal(cfg.level(25).min_offset, -20, "min offset");
  check_equal(cfg.level(25).max_offset, 20, "max offset");
  check(cfg.apply_write(0x0400 + 8 * 25, 0x8765432Au), "LEVEL word 0");
  check_equal(cfg.level(25).change_start, 0x2A, "change_start");
  check_equal(cfg.level(25).field_width, 6, "field_width");
  check(!cfg.apply_write(0x0400 + 8 * 26, 0), "LEVEL past entry 25");

  check(cfg.apply_write(0x050C, 0x00001234u), "MODE write");
  check_equal(cfg.read_start(3), 0x34, "read_start");
  check_equal(cfg.dout_start(3), 0x12, "dout_start");

  check(cfg.apply_write(0x1000 + 0x40 * 2 + 4 * 14, 0xFFu), "TRACKED write");
  check_equal<int>(cfg.tracked[2][14], -1, "TRACKED sign");
  check(!cfg.apply_write(0x1000 + 0x3C, 0), "TRACKED level 15");
  check(cfg.apply_write(0x2000 + 0x40 * 31, 0x80u), "RETRY write");
  check_equal<int>(cfg.retry[31][0], -128, "RETRY sign");

  check(!cfg.apply_write(0x0022, 0), "unaligned");
  check(!cfg.apply_write(0x0040, 0), "counter is read-only");
  check(!cfg.apply_write(0x3000, 0), "unmapped");
}

// ----------------------------------------------------------------------------
// Predictor
// ----------------------------------------------------------------------------
void test_hard_sequence() {
  RrsConfigImage cfg = base_config();
  cfg.history[3] = 2;
  cfg.history_enable = true;
  RequestPredictor predictor(cfg, base_request());

  // Steps 2, 3, then 0 with wrap
  const int steps[3] = {2, 3, 0};
  for (int attempt = 0; attempt < 3; ++attempt) {
    check(predictor.phase() == RequestPredictor::Phase::kRead, "waits for a read");
    const ReadPrediction read = predictor.next_read(cfg);
    check(!read.soft, "hard read");
    check_equal(read.attempt, attempt, "attempt index");
    check_equal(read.step, steps[attempt], "retry step");
    check_equal<int>(read.checked, 0x0022, "checked levels");
    check_equal<int>(read.written, 0x0022, "written levels");
    const int retry = steps[attempt] * 2 - 3;
    check_equal(read.offsets[1], -3 + retry, "level 1 offset");
    check_equal(read.offsets[5], 1 + retry, "level 5 offset");

    predictor.read_issued();
    check(predictor.delivering(), "hard data-out delivers");
    check(predictor.data_out(cfg, {0x0ull, ~0x0ull}), "delivery");
    check_equal<size_t>(predictor.delivery().size(), 2, "delivery beats");
    check_equal(predictor.delivery()[0][0], 9, "bit 0 is +HARD_LLR");
    check_equal(predictor.delivery()[1][63], -9, "bit 1 is -HARD_LLR");
    predictor.verdict(attempt == 2, static_cast<uint16_t>(0x100 + attempt));
  }
  check(predictor.done(), "done after pass");
  const RrsCompletion& done = predictor.completion();
  check_equal(done.status, static_cast<int>(kStatusOk), "OK");
  check_equal(done.attempts, 3, "three attempts");
  check_equal(done.step, 0, "last step");
  check(!done.soft_started, "no soft attempt");
  check_equal<int>(done.info, 0x102, "info of the pass");
  check(predictor.history_write().valid, "history written");
  check_equal(predictor.history_write().group, 3, "history group");
  check_equal(predictor.history_write().step, 0, "history step");

  // Tracked write before the read is picked is seen by the read
  RequestPredictor second(cfg, base_request());
  cfg.tracked[3][1] = 20;
  check_equal(second.next_read(cfg).offsets[1], 20 + 1, "read takes current TRACKED");

  // Failing all hard attempts without soft
  RrsConfigImage plain = base_config();
  RequestPredictor failing(plain, base_request());
  for (int attempt = 0; attempt < 3; ++attempt) {
    failing.read_issued();
    failing.data_out(plain, {0});
    failing.verdict(false, 0x77);
  }
  check_equal(failing.completion().status, static_cast<int>(kStatusUncorrectable),
              "UNCORRECTABLE");
  check_equal(failing.completion().attempts, 3, "attempts at UNCORRECTABLE");
  check_equal(failing.completion().step, 2, "step at UNCORRECTABLE");
  check(!failing.history_write().valid, "no history on failure");
}

void test_soft_sequence() {
  RrsConfigImage cfg = base_config();
  cfg.history[3] = 1;
  cfg.history_enable = true;
  RrsRequest req = base_request();
  req.hard_limit = 2;
  req.soft_enable = true;
  req.beats = 1;
  RequestPredictor predictor(cfg, req);

  for (int attempt = 0; attempt < 2; ++attempt) {
    predictor.read_issued();
    predictor.data_out(cfg, {0});
    predictor.verdict(false, static_cast<uint16_t>(attempt + 1));
  }

  // Cell 0: c 0, d 3. Cell 1: c 0, d -3. Cell 2: noisy. Cell 3: c 1, d 0.
  const int pattern[4][kSoftReads] = {
      {1, 1, 1, 0, 0, 0, 0}, {0, 0, 0, 0, 1, 1, 1}, {0, 0, 1, 0, 1, 0, 0}, {1, 1, 1, 1, 1, 1, 1}};
  std::array<uint64_t, kSoftReads> raw{};
  for (int cell = 0; cell < 4; ++cell) {
    for (int index = 0; index < kSoftReads; ++index) {
      raw[index] |= static_cast<uint64_t>(pattern[cell][index]) << cell;
    }
  }

  // Centre step 1, soft step 5, level 1: tracked -3, retry -1
  for (int position = 0; position < kSoftReads; ++position) {
    check(predictor.soft_due(), "soft read due");
    const ReadPrediction read = predictor.next_read(cfg);
    check_equal(read.soft_index, kSoftOrder[position], "soft order");
    check_equal(read.position, position, "soft position");
    check_equal(read.step, 1, "soft centre step");
    check_equal(read.offsets[1], -4 + (read.soft_index - 3) * 5, "soft offset");
    predictor.read_issued();
    check(predictor.delivering() == (position == 6), "only read 6 delivers");
    predictor.data_out(cfg, {raw[read.soft_index]});
  }

  // Table 2 {6, 10, 14, 40, -8, -12, -20, -30} at scale 1
  check_equal<size_t>(predictor.delivery().size(), 1, "soft delivery beats");
  const BeatLlrs& beat = predictor.delivery()[0];
  check_equal(beat[0], 15, "d 3 takes T[3] 40 >> 1, clamped");
  check_equal(beat[1], 4, "d -3 takes -T[4] 8 >> 1");
  check_equal(beat[2], 0, "noisy cell");
  check_equal(beat[3], -3, "d 0 takes min(6, 30) >> 1, negated for c 1");
  check_equal(beat[4], 3, "d 0, c 0");

  predictor.verdict(true, 0x4242);
  const RrsCompletion& done = predictor.completion();
  check_equal(done.status, static_cast<int>(kStatusOk), "soft pass");
  check_equal(done.attempts, 2, "hard attempts before soft");
  check_equal(done.step, 2, "step of the last hard attempt");
  check(done.soft_started, "soft started");
  check_equal<int>(done.info, 0x4242, "soft info");
  check(!predictor.history_write().valid, "soft pass keeps history");

  // Failing soft attempt
  RequestPredictor failing(cfg, req);
  for (int attempt = 0; attempt < 2 + kSoftReads; ++attempt) {
    failing.read_issued();
    failing.data_out(cfg, {0});
    if (failing.phase() == RequestPredictor::Phase::kVerdict) failing.verdict(false, 9);
  }
  check_equal(failing.completion().status, static_cast<int>(kStatusUncorrectable),
              "soft failure");
  check(failing.completion().soft_started, "soft failure soft_started");
}

void test_special_requests() {
  RrsConfigImage cfg = base_config();
  cfg.history[3] = 3;

  // Soft range at the end of the hard attempts
  set_level(cfg, 9, 15, -10, 10);
  RrsRequest req = base_request();
  req.hard_limit = 1;
  req.soft_enable = true;
  RequestPredictor range(cfg, req);
  check(range.latched().soft_range, "range latched");
  range.read_issued();
  range.data_out(cfg, {0});
  range.verdict(false, 0x31);
  check_equal(range.completion().status, static_cast<int>(kStatusSoftRange), "SOFT_RANGE");
  check_equal(range.completion().attempts, 1, "SOFT_RANGE attempts");
  check_equal(range.completion().step, 3, "SOFT_RANGE step");
  check(!range.completion().soft_started, "SOFT_RANGE soft not started");
  check_equal<int>(range.completion().info, 0x31, "SOFT_RANGE info");

  // Soft only and out of range: completes at once
  req.hard_limit = 0;
  RequestPredictor soft_range_only(cfg, req);
  check(soft_range_only.done(), "soft-only out of range ends at once");
  check_equal(soft_range_only.completion().status, static_cast<int>(kStatusSoftRange),
              "soft-only SOFT_RANGE");
  check_equal(soft_range_only.completion().step, 3, "soft-only step is history");

  // Soft only, in range
  RrsConfigImage wide = base_config();
  wide.history[3] = 3;
  RequestPredictor soft_only(wide, req);
  check(soft_only.soft_due(), "soft-only starts with a soft read");
  check_equal(soft_only.next_read(wide).soft_index, 3, "soft-only first read is k 3");

  // Invalid request
  req.die = 3;
  wide.die_last = 2;
  RequestPredictor invalid(wide, req);
  check(invalid.done(), "invalid ends at once");
  check_equal(invalid.completion().status, static_cast<int>(kStatusInvalid), "INVALID");
  check_equal(invalid.completion().attempts, 0, "INVALID attempts");
  check_equal(invalid.completion().step, 3, "INVALID step is history");
  check_equal<int>(invalid.completion().tag, 0x5A, "INVALID tag");

  // Ended by the block
  RequestPredictor ended(base_config(), base_request());
  ended.read_issued();
  ended.end(kStatusAborted);
  check_equal(ended.completion().status, static_cast<int>(kStatusAborted), "ABORTED");
  check_equal(ended.completion().attempts, 1, "ABORTED attempts");
}

// ----------------------------------------------------------------------------
// Scoreboard on scripted traffic
// ----------------------------------------------------------------------------
// Offsets of base_config(), group 3: level 1 is entry 5, level 5 is entry 9
std::array<int, kLevelEntries> applied(int step, int soft_index = -1, int step_size = 5) {
  std::array<int, kLevelEntries> offsets{};
  const int shift = soft_index < 0 ? 0 : (soft_index - 3) * step_size;
  offsets[5] = 2 * step - 6 + shift;
  offsets[9] = 2 * step - 2 + shift;
  offsets[4] = 77;
  return offsets;
}

std::array<int, kBeatCells> hard_beat(uint64_t raw, int magnitude) {
  std::array<int, kBeatCells> llrs{};
  for (int cell = 0; cell < kBeatCells; ++cell) {
    llrs[cell] = ((raw >> cell) & 1) ? -magnitude : magnitude;
  }
  return llrs;
}

struct Scripted {
  tb::ErrorLog log;
  RrsScoreboard board{&log};
  uint64_t cycle = 100;

  Scripted() {
    log.stop_throwing();
    board.set_config(base_config());
  }

  void request(const RrsRequest& req) { board.on_request(cycle++, req); }
  void read(int die, uint32_t row, const std::array<int, kLevelEntries>& offsets) {
    board.on_array_read(cycle++, die, row, offsets);
  }
  void data_out(const RrsRequest& req, const std::vector<uint64_t>& raw, bool complete = true) {
    board.on_data_out(cycle++, req.die, req.row, req.column, raw, complete);
  }
  void hard_delivery(int tag, const std::vector<uint64_t>& raw, int magnitude = 9) {
    for (size_t beat = 0; beat < raw.size(); ++beat) {
      board.on_llr_beat(cycle++, tag, hard_beat(raw[beat], magnitude), beat + 1 == raw.size(),
                        false);
    }
  }
  void verdict(int tag, bool pass, uint16_t info) { board.on_verdict(cycle++, tag, pass, info); }
  void complete(uint8_t tag, int status, int attempts, int step, bool soft, uint16_t info) {
    board.on_completion(cycle++, RrsCompletion{tag, status, attempts, step, soft, info});
  }
  size_t end() {
    board.finish();
    return log.count();
  }
};

RrsRequest scripted_request() {
  RrsRequest req = base_request();
  req.beats = 1;
  return req;
}

void test_scoreboard_hard() {
  std::printf("scoreboard: passing traffic, no error expected\n");
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    req.beats = 2;
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x1, 0x8000000000000000ull});
    bench.hard_delivery(4, {0x1, 0x8000000000000000ull});
    bench.verdict(4, false, 0x10);
    bench.read(2, req.row, applied(1));
    bench.data_out(req, {0x3, 0x0});
    bench.hard_delivery(5, {0x3, 0x0});
    bench.verdict(5, true, 0x11);
    bench.complete(0x5A, kStatusOk, 2, 1, false, 0x11);
    check_equal<size_t>(bench.end(), 0, "two hard attempts pass");
    check_equal<uint64_t>(bench.board.verdicts_matched(), 2, "two verdicts matched");
    check_equal<uint64_t>(bench.board.completions(), 1, "one completion");
  }

  std::printf("scoreboard: errors expected below\n");
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(1));
    check(bench.log.count() == 1, "read at the wrong step is caught");
  }
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(1, {0x2});
    check(bench.log.count() == 1, "wrong LLR is caught");
  }
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(1, {0x0});
    bench.verdict(1, true, 0x22);
    bench.complete(0x5A, kStatusOk, 1, 0, false, 0x23);
    check_equal<size_t>(bench.end(), 1, "wrong info is caught");
  }
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    req.hard_limit = 1;
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(1, {0x0});
    bench.verdict(1, false, 0x22);
    bench.complete(0x5A, kStatusOk, 1, 0, false, 0x22);
    check_equal<size_t>(bench.end(), 1, "OK instead of UNCORRECTABLE is caught");
  }
  {
    Scripted bench;
    RrsRequest older = scripted_request();
    RrsRequest younger = scripted_request();
    younger.tag = 0x5B;
    younger.row = 0x000777;
    bench.request(older);
    bench.request(younger);
    bench.read(2, younger.row, applied(0));
    check(bench.log.count() == 1, "first reads out of acceptance order are caught");
  }
  {
    Scripted bench;
    RrsRequest first = scripted_request();
    RrsRequest second = scripted_request();
    second.tag = 0x60;
    second.die = 1;
    bench.request(first);
    bench.request(second);
    bench.read(2, first.row, applied(0));
    bench.data_out(first, {0x0});
    bench.hard_delivery(7, {0x0});
    bench.read(1, second.row, applied(0));
    bench.data_out(second, {0x0});
    bench.hard_delivery(7, {0x0});
    check(bench.log.count() == 1, "tag taken again before its verdict is caught");
  }
  {
    Scripted bench;
    bench.request(scripted_request());
    check_equal<size_t>(bench.end(), 1, "missing completion is caught");
  }
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.read(1, req.row, applied(0));
    check(bench.log.count() == 1, "read on another die is caught");
  }
}

void test_scoreboard_special() {
  std::printf("scoreboard: special traffic, no error expected\n");

  // INVALID and SOFT_RANGE at once, history step in the completion
  {
    Scripted bench;
    RrsConfigImage cfg = base_config();
    cfg.history[3] = 2;
    bench.board.set_config(cfg);
    RrsRequest req = scripted_request();
    req.beats = 0;
    bench.request(req);
    bench.complete(0x5A, kStatusInvalid, 0, 2, false, 0);
    check_equal<size_t>(bench.end(), 0, "INVALID at once");
  }

  // History written by a pass and latched by the next request
  {
    Scripted bench;
    RrsConfigImage cfg = base_config();
    cfg.history_enable = true;
    bench.board.set_config(cfg);
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(0, {0x0});
    bench.verdict(0, false, 1);
    bench.read(2, req.row, applied(1));
    bench.data_out(req, {0x0});
    bench.hard_delivery(1, {0x0});
    bench.verdict(1, true, 2);
    bench.complete(0x5A, kStatusOk, 2, 1, false, 2);
    check_equal(bench.board.history(3), 1, "history predicted");
    bench.board.on_history_read(bench.cycle++, 3, 1);

    bench.cycle += 100;
    RrsRequest next = scripted_request();
    next.tag = 0x11;
    bench.request(next);
    bench.read(2, next.row, applied(1));
    bench.data_out(next, {0x0});
    bench.hard_delivery(2, {0x0});
    bench.verdict(2, true, 3);
    bench.complete(0x11, kStatusOk, 1, 1, false, 3);
    check_equal<size_t>(bench.end(), 0, "history latched by the next request");
  }

  // Soft attempt after one hard attempt
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    req.hard_limit = 1;
    req.soft_enable = true;
    req.beats = 1;
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(3, {0x0});
    bench.verdict(3, false, 0x40);

    // Cell 0: d 3, cell 1: d -3, cell 2: noisy, cell 3: c 1, d 0
    const uint64_t raw[kSoftReads] = {0x9, 0xD, 0xD, 0x8, 0xE, 0xA, 0xA};
    for (int index : kSoftOrder) {
      bench.read(2, req.row, applied(0, index));
      bench.data_out(req, {raw[index]});
    }
    std::array<int, kBeatCells> expected{};
    expected.fill(3);
    expected[0] = 15;
    expected[1] = 4;
    expected[2] = 0;
    expected[3] = -3;
    bench.board.on_llr_beat(bench.cycle++, 8, expected, true, false);
    bench.verdict(8, true, 0x41);
    bench.complete(0x5A, kStatusOk, 1, 0, true, 0x41);
    check_equal<size_t>(bench.end(), 0, "soft attempt");
    check_equal<uint64_t>(bench.board.soft_attempts(), 1, "soft attempt counted");
  }

  // Abort during a delivery: closing beat, late verdict, ABORTED
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    req.beats = 4;
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.board.on_llr_beat(bench.cycle++, 6, hard_beat(0x5, 9), false, false);
    bench.board.on_abort(bench.cycle++);
    bench.data_out(req, {0x5, 0x6}, false);
    bench.board.on_llr_beat(bench.cycle++, 6, std::array<int, kBeatCells>{}, true, true);
    bench.verdict(6, false, 0x99);
    bench.complete(0x5A, kStatusAborted, 1, 0, false, 0);
    check_equal<size_t>(bench.end(), 0, "abort mid-delivery");
    check_equal<uint64_t>(bench.board.verdicts_late(), 1, "verdict of a cut delivery is late");
  }

  // Abort before the next attempt was picked may count it or not
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(2, {0x0});
    bench.verdict(2, false, 0x7);
    bench.cycle += 50;
    bench.board.on_abort(bench.cycle++);
    bench.complete(0x5A, kStatusAborted, 2, 1, false, 0x7);
    check_equal<size_t>(bench.end(), 0, "abort after the retry was picked");
  }

  // Verdict after VERDICT_TIMEOUT
  {
    Scripted bench;
    RrsConfigImage cfg = base_config();
    cfg.verdict_timeout = 100;
    bench.board.set_config(cfg);
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(9, {0x0});
    bench.cycle += 200;
    bench.complete(0x5A, kStatusVerdictTimeout, 1, 0, false, 0);
    bench.verdict(9, true, 0x5);
    check_equal<size_t>(bench.end(), 0, "verdict timeout");
    check_equal<uint64_t>(bench.board.verdicts_late(), 1, "verdict after timeout is late");
  }

  // Reset drops every prediction
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.board.on_reset(bench.cycle++);
    check(bench.board.idle(), "idle after reset");
    check_equal<size_t>(bench.end(), 0, "reset drops predictions");
  }

  // HARD_LLR written while the data-out runs: either value is accepted
  for (int magnitude : {9, 5, 7}) {
    if (magnitude == 7) std::printf("scoreboard: one error expected below\n");
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    RrsConfigImage cfg = base_config();
    cfg.hard_llr = 5;
    bench.board.set_config(cfg);
    bench.data_out(req, {0x0});
    bench.hard_delivery(1, {0x0}, magnitude);
    bench.verdict(1, true, 0);
    bench.complete(0x5A, kStatusOk, 1, 0, false, 0);
    check_equal<size_t>(bench.end(), magnitude == 7 ? 1 : 0, "HARD_LLR written during a data-out");
  }

  // Level 2 shares the template of masked level 1
  for (bool stale : {false, true}) {
    if (stale) std::printf("scoreboard: one error expected below\n");
    Scripted bench;
    RrsConfigImage cfg = base_config();
    set_level(cfg, 6, 11, -40, 40);
    bench.board.set_config(cfg);
    RrsRequest req = scripted_request();
    bench.request(req);
    auto first = applied(0);
    first[6] = -5;
    bench.read(2, req.row, first);
    bench.data_out(req, {0x0});
    bench.hard_delivery(1, {0x0});
    bench.verdict(1, false, 0);
    auto second = applied(1);
    second[6] = stale ? -5 : -3;
    bench.read(2, req.row, second);
    bench.data_out(req, {0x0});
    bench.hard_delivery(2, {0x0});
    bench.verdict(2, true, 0);
    bench.complete(0x5A, kStatusOk, 2, 1, false, 0);
    check_equal<size_t>(bench.end(), stale ? 1 : 0, "level sharing a template");
  }

  // Length error: delivery closed after one beat, PHY_LENGTH, late verdict
  {
    Scripted bench;
    bench.board.tolerate_statuses(1u << kStatusPhyLength);
    RrsRequest req = scripted_request();
    req.beats = 3;
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.board.on_llr_beat(bench.cycle++, 4, hard_beat(0x9, 9), false, false);
    bench.board.on_llr_beat(bench.cycle++, 4, std::array<int, kBeatCells>{}, true, true);
    bench.data_out(req, {0x9, 0x1});
    bench.complete(0x5A, kStatusPhyLength, 1, 0, false, 0);
    bench.verdict(4, false, 0);
    check_equal<size_t>(bench.end(), 0, "length error");
    check_equal<uint64_t>(bench.board.aborted_deliveries(), 1, "cut delivery counted");
  }

  // Data-out cut before its first beat runs again
  {
    Scripted bench;
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {}, false);
    bench.data_out(req, {0x3});
    bench.hard_delivery(2, {0x3});
    bench.verdict(2, true, 0x1);
    bench.complete(0x5A, kStatusOk, 1, 0, false, 0x1);
    check_equal<size_t>(bench.end(), 0, "data-out cut and run again");
  }

  // Older request ends by DIE_TIMEOUT before its first read, the younger reads
  {
    Scripted bench;
    bench.board.tolerate_statuses(1u << kStatusDieTimeout);
    RrsRequest older = scripted_request();
    RrsRequest younger = scripted_request();
    younger.tag = 0x5B;
    younger.row = 0x000777;
    bench.request(older);
    bench.request(younger);
    bench.read(2, younger.row, applied(0));
    bench.data_out(younger, {0x0});
    bench.hard_delivery(1, {0x0});
    bench.verdict(1, true, 0x2);
    bench.complete(0x5B, kStatusOk, 1, 0, false, 0x2);
    bench.complete(0x5A, kStatusDieTimeout, 0, 0, false, 0);
    check_equal<size_t>(bench.end(), 0, "DIE_TIMEOUT of an older request");
  }

  // PHY timeout while the retry's read was picked but not yet issued
  {
    Scripted bench;
    bench.board.tolerate_statuses(1u << kStatusPhyTimeout);
    RrsRequest req = scripted_request();
    bench.request(req);
    bench.read(2, req.row, applied(0));
    bench.data_out(req, {0x0});
    bench.hard_delivery(1, {0x0});
    bench.verdict(1, false, 0x3);
    bench.complete(0x5A, kStatusPhyTimeout, 2, 1, false, 0x3);
    check_equal<size_t>(bench.end(), 0, "PHY timeout during a level change");
  }

  // Stray verdict is counted, not matched
  {
    Scripted bench;
    bench.verdict(3, true, 0);
    check_equal<size_t>(bench.end(), 0, "stray verdict");
    check_equal<uint64_t>(bench.board.verdicts_stray(), 1, "stray verdict counted");
  }
}

// ----------------------------------------------------------------------------
// Vector front end for the NumPy check
// ----------------------------------------------------------------------------
// table S T0..T7            -> seven scaled values by delta -3 to +3
// soft S T0..T7 W0..W6      -> 64 channel LLRs of one beat, W_k of soft read k
// offset MIN MAX TR RT STEP -> hard offset, then soft offsets k 0 to 6
int run_vectors() {
  std::string line;
  long number = 0;
  while (std::getline(std::cin, line)) {
    ++number;
    if (line.empty()) continue;
    std::istringstream input(line);
    std::string kind;
    input >> kind;
    RrsConfigImage cfg;

    if (kind == "table" || kind == "soft") {
      long long value = 0;
      if (!(input >> value) || value < 0 || value > 15) return 2;
      cfg.scale[0] = static_cast<int>(value);
      for (int region = 0; region < kRegions; ++region) {
        if (!(input >> value) || value < INT16_MIN || value > INT16_MAX) return 2;
        cfg.llr_table[0][region] = static_cast<int16_t>(value);
      }
      const auto scaled = scaled_table(cfg, 0);
      if (kind == "table") {
        for (int index = 0; index < kSoftReads; ++index) std::printf("%d ", scaled[index]);
        std::printf("\n");
        continue;
      }
      SoftRaw raw;
      for (int index = 0; index < kSoftReads; ++index) {
        unsigned long long word = 0;
        if (!(input >> word)) return 2;
        raw[index].assign(1, word);
      }
      const auto llrs = soft_llrs(scaled, raw);
      for (int cell = 0; cell < kBeatCells; ++cell) std::printf("%d ", llrs[0][cell]);
      std::printf("\n");
      continue;
    }

    if (kind == "offset") {
      int low = 0;
      int high = 0;
      int tracked = 0;
      int retry = 0;
      int step = 0;
      if (!(input >> low >> high >> tracked >> retry >> step)) return 2;
      cfg.level_word1[0] = level_word1(low, high);
      cfg.tracked[0][0] = static_cast<int8_t>(tracked);
      cfg.retry[0][0] = static_cast<int8_t>(retry);
      std::printf("%d", read_offsets(cfg, 0, kModeSlc, 0, -1, step)[0]);
      for (int index = 0; index < kSoftReads; ++index) {
        std::printf(" %d", read_offsets(cfg, 0, kModeSlc, 0, index, step)[0]);
      }
      std::printf("\n");
      continue;
    }

    std::fprintf(stderr, "model_test: line %ld does not parse\n", number);
    return 2;
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1 && std::strcmp(argv[1], "--vectors") == 0) return run_vectors();

  test_scaling();
  test_combine();
  test_offsets();
  test_descriptor();
  test_registers();
  test_hard_sequence();
  test_soft_sequence();
  test_special_requests();
  test_scoreboard_hard();
  test_scoreboard_special();

  std::printf("%d checks, %d failures\n", checks, failures);
  if (failures != 0 || checks == 0) {
    std::printf("sequencer model self-test FAILED\n");
    return 1;
  }
  std::printf("sequencer model self-test passed\n");
  return 0;
}
