// ============================================================================
// model_test.cpp
// Self-test of the reference model on hand-made pages
// ============================================================================

#include "ryg_model.h"

#include <chrono>
#include <cmath>
#include <cstdio>
#include <functional>
#include <random>
#include <set>

using namespace ryg;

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

// Cell behaviour: conducts(cell, offset, repeat index)
using CellFunction = std::function<bool(int, int, int)>;

ReadObs make_read(uint32_t beats, int offset, int repeat_index, const CellFunction& conducts,
                  bool polarity = false) {
  ReadObs read;
  read.offset = offset;
  read.beats.assign(beats, 0);
  for (uint32_t beat = 0; beat < beats; ++beat) {
    uint64_t word = 0;
    for (int cell = 0; cell < 64; ++cell) {
      if (conducts(static_cast<int>(beat * 64 + cell), offset, repeat_index)) word |= 1ull << cell;
    }
    read.beats[beat] = polarity ? ~word : word;
  }
  return read;
}

PageObs make_page(const Descriptor& desc, const CellFunction& conducts, bool polarity = false) {
  PageObs page;
  for (int offset : Model::level_offsets(desc)) {
    for (uint32_t r = 0; r < desc.repeat; ++r) {
      page.reads.push_back(make_read(desc.page_beats, offset, static_cast<int>(r), conducts,
                                     polarity));
    }
  }
  return page;
}

// Page of a bisecting job, walked with the model's decisions
PageObs make_bisect_page(const Descriptor& desc, const LevelEntry& level,
                         const CellFunction& conducts, std::vector<int>& visited) {
  PageObs page;
  std::vector<int> offsets;
  std::vector<uint32_t> counts;
  int next = desc.start;
  visited.clear();
  for (;;) {
    visited.push_back(next);
    for (uint32_t r = 0; r < desc.repeat; ++r) {
      ReadObs read = make_read(desc.page_beats, next, static_cast<int>(r), conducts);
      uint32_t count = 0;
      for (uint64_t word : read.beats) count += __builtin_popcountll(word);
      offsets.push_back(next);
      counts.push_back(count);
      page.reads.push_back(read);
    }
    if (!Model::bisect_next(desc, level, offsets, counts, next)) break;
    if (visited.size() > 20) break;
  }
  return page;
}

Descriptor base_descriptor() {
  Descriptor desc;
  desc.job_id = 0x1234;
  desc.pages = 1;
  desc.page_beats = 1;
  desc.levels = 8;
  desc.repeat = 1;
  desc.step = 1;
  desc.result_base = 0x10000000ull;
  return desc;
}

LevelEntry wide_level() {
  LevelEntry level;
  level.min_offset = -128;
  level.max_offset = 127;
  return level;
}

uint32_t bin(const HistSet& hist, int offset) {
  return hist.a[offset + 128];
}

uint64_t word_at(const Expected& expected, uint64_t address) {
  const auto found = expected.mem.find(address);
  return found == expected.mem.end() ? 0xDEADDEADDEADDEADull : found->second;
}

// Record of window cell from the dump, one bit at a time
uint32_t window_from_dump(const Expected& expected, uint64_t block, int cell) {
  const int word = cell / 64;
  const int index = cell % 64;
  uint32_t record = 0;
  for (int bit = 0; bit < 10; ++bit) {
    const int position = 10 * index + bit;
    const uint64_t beat = word_at(expected, block + 8 * (10 * word + position / 64));
    record |= static_cast<uint32_t>((beat >> (position % 64)) & 1u) << bit;
  }
  return record;
}

// ----------------------------------------------------------------------------
// Erased page
// ----------------------------------------------------------------------------
void test_erased() {
  for (int order = 0; order < 2; ++order) {
    Model model;
    Descriptor desc = base_descriptor();
    desc.order = static_cast<uint32_t>(order);
    desc.levels = 256;
    desc.page_beats = 4;
    desc.read_records = true;
    desc.start = order == ORDER_ASCENDING ? -128 : 127;
    const PageObs page = make_page(desc, [](int, int, int) { return true; });
    const Expected expected = model.run_job(desc, wide_level(), {page});

    check(expected.mismatch.empty(), "erased: no mismatch");
    check_equal(expected.status, 0, "erased: status");
    check_equal(bin(expected.hist, -128), 256u, "erased: all cells at -128");
    check_equal(expected.hist.above_a, 0u, "erased: no above");
    uint64_t total = 0;
    for (int b = 0; b < kBins; ++b) total += expected.hist.a[b];
    check_equal(total, uint64_t{256}, "erased: histogram sums to cells");
    const PageResult& result = expected.pages.at(0);
    check_equal(result.counts.size(), size_t{256}, "erased: read count");
    if (order == ORDER_ASCENDING) {
      check_equal(result.counts[0].binned_a, 256u, "erased ascending: binned on read 0");
    } else {
      check_equal(result.counts[255].last_a, 256u, "erased descending: last on the last read");
      check_equal(result.counts[255].binned_a, 0u, "erased descending: none binned");
    }
    check_equal(result.counts[100].conducting, 256u, "erased: conducting");
    check_equal(expected.reads_done, 256u, "erased: reads done");
    check_equal(expected.pages_done, 1u, "erased: pages done");
    check_equal(expected.comp_lo, 0x00201234u, "erased: completion low word");
    check_equal(expected.comp_hi, 0x00010000u, "erased: completion high word");
  }
}

// ----------------------------------------------------------------------------
// Non-monotonic cells, window and flip-backs
// ----------------------------------------------------------------------------
const std::vector<std::set<int>> kOddCells = {
    {3, 4, 5, 6, 7},     // monotonic
    {1, 4, 5, 6, 7},     // noise below the run
    {3, 4, 5, 7},        // gap near the top
    {1, 2, 5, 6},        // two separate runs
    {2, 3, 4},           // run that ends below the top
    {},                  // never
    {7},                 // top level only
    {0, 1, 2, 3, 4, 5, 6, 7},
    {0},                 // bottom level only
};

bool odd_conducts(int cell, int offset, int) {
  if (cell >= static_cast<int>(kOddCells.size())) return false;
  return kOddCells[cell].count(offset) != 0;
}

void test_non_monotonic() {
  const int ascending_bins[] = {3, 1, 3, 1, 2, -1, 7, 0, 0};
  const int descending_bins[] = {3, 4, 7, 5, 2, -1, 7, 0, 0};
  const uint32_t records[] = {0x103, 0x301, 0x303, 0x301, 0x302, 0x000, 0x107, 0x100, 0x300};
  const uint32_t ascending_flips[] = {0, 1, 1, 1, 0, 1, 1, 1};
  const uint32_t descending_flips[] = {0, 1, 1, 1, 0, 1, 1, 1};

  for (int order = 0; order < 2; ++order) {
    Model model;
    Descriptor desc = base_descriptor();
    desc.order = static_cast<uint32_t>(order);
    desc.start = order == ORDER_ASCENDING ? 0 : 7;
    desc.page_beats = 256;
    desc.window = true;
    desc.read_records = true;
    const PageObs page = make_page(desc, odd_conducts);
    const Expected expected = model.run_job(desc, wide_level(), {page});
    check(expected.mismatch.empty(), "non-monotonic: no mismatch");

    const int* bins = order == ORDER_ASCENDING ? ascending_bins : descending_bins;
    uint32_t hand[8] = {};
    uint32_t above = 256 * 64 - 9;
    for (int cell = 0; cell < 9; ++cell) {
      if (bins[cell] < 0) {
        ++above;
      } else {
        hand[bins[cell]]++;
      }
    }
    for (int offset = 0; offset < 8; ++offset) {
      check_equal(bin(expected.hist, offset), hand[offset], "non-monotonic: bin");
    }
    check_equal(expected.hist.above_a, above, "non-monotonic: above range");

    // Window records and their dump
    const PageResult& result = expected.pages.at(0);
    const uint64_t block = desc.result_base + 0x1000;
    for (int cell = 0; cell < 9; ++cell) {
      check_equal(static_cast<uint32_t>(result.window.at(cell)), records[cell],
                  "non-monotonic: window record");
      check_equal(window_from_dump(expected, block, cell), records[cell],
                  "non-monotonic: window dump");
    }
    check_equal(window_from_dump(expected, block, 16383), 0u, "non-monotonic: last window cell");

    // Flip-backs per read, level order
    const uint32_t* flips = order == ORDER_ASCENDING ? ascending_flips : descending_flips;
    for (int read = 0; read < 8; ++read) {
      check_equal(result.counts.at(read).flip_backs, flips[read], "non-monotonic: flip-backs");
    }
  }
  check(true, "non-monotonic: done");
}

// ----------------------------------------------------------------------------
// Noiseless page: both orders give one histogram
// ----------------------------------------------------------------------------
void test_orders_agree() {
  std::mt19937 random(7);
  std::uniform_int_distribution<int> threshold(-60, 80);
  const uint32_t beats = 40;
  std::vector<int> thresholds(beats * 64);
  for (int& value : thresholds) value = threshold(random);
  const CellFunction conducts = [&](int cell, int offset, int) { return offset >= thresholds[cell]; };

  Descriptor ascending = base_descriptor();
  ascending.page_beats = beats;
  ascending.levels = 50;
  ascending.step = 2;
  ascending.repeat = 2;
  ascending.start = -40;
  Descriptor descending = ascending;
  descending.order = ORDER_DESCENDING;
  descending.start = -40 + 49 * 2;

  Model model;
  const Expected up = model.run_job(ascending, wide_level(), {make_page(ascending, conducts)});
  const Expected down = model.run_job(descending, wide_level(), {make_page(descending, conducts)});
  check(up.mismatch.empty() && down.mismatch.empty(), "orders: no mismatch");
  check_equal(up.set_index, 0, "orders: first job takes set 0");
  check_equal(down.set_index, 1, "orders: second job takes set 1");

  // Hand histogram: first visited offset at or above the threshold
  uint32_t hand[kBins] = {};
  uint32_t above = 0;
  for (int value : thresholds) {
    int offset = -40;
    while (offset < value) offset += 2;
    if (offset > 58) {
      ++above;
    } else {
      hand[offset + 128]++;
    }
  }
  bool same = true;
  for (int b = 0; b < kBins; ++b) {
    same = same && up.hist.a[b] == hand[b] && down.hist.a[b] == hand[b];
  }
  check(same, "orders: ascending and descending match the hand histogram");
  check_equal(up.hist.above_a, above, "orders: ascending above range");
  check_equal(down.hist.above_a, above, "orders: descending above range");
}

// ----------------------------------------------------------------------------
// Descending repeats
// ----------------------------------------------------------------------------
void test_descending_repeat() {
  const CellFunction conducts = [](int cell, int offset, int repeat) {
    if (cell != 0) return false;
    if (offset == 11) return true;
    if (offset == 10) return repeat == 1;
    return false;
  };
  for (int order = 0; order < 2; ++order) {
    Model model;
    Descriptor desc = base_descriptor();
    desc.order = static_cast<uint32_t>(order);
    desc.levels = 3;
    desc.repeat = 2;
    desc.start = order == ORDER_ASCENDING ? 9 : 11;
    desc.page_beats = 256;
    desc.window = true;
    const Expected expected = model.run_job(desc, wide_level(), {make_page(desc, conducts)});
    check(expected.mismatch.empty(), "repeat: no mismatch");
    check_equal(bin(expected.hist, 10), 1u, "repeat: bin 10");
    check_equal(bin(expected.hist, 11), 0u, "repeat: bin 11 empty");
    check_equal(bin(expected.hist, 9), 0u, "repeat: bin 9 empty");
    const PageResult& result = expected.pages.at(0);
    check_equal(static_cast<uint32_t>(result.window.at(0)), 0x30Au, "repeat: window record");
    const int binning_read = order == ORDER_ASCENDING ? 3 : 5;
    check_equal(result.counts.at(binning_read).binned_a, 1u, "repeat: binning read");
    check_equal(result.counts.at(binning_read).bin_offset, 10, "repeat: binning offset");
    check_equal(result.counts.at(3).toggles, 1u, "repeat: toggle on the second read at 10");
    uint32_t flips = 0;
    for (const ReadCounts& counts : result.counts) flips += counts.flip_backs;
    check_equal(flips, 0u, "repeat: no flip-backs");
  }
}

// ----------------------------------------------------------------------------
// Classes, memory layout and records
// ----------------------------------------------------------------------------
void test_layout() {
  Model model;
  Descriptor desc = base_descriptor();
  desc.job_id = 0xBEEF;
  desc.pages = 2;
  desc.page_beats = 256;
  desc.levels = 4;
  desc.repeat = 2;
  desc.step = 3;
  desc.start = -5;
  desc.row = 0xFFFFF0;
  desc.row_stride = 0x20;
  desc.window = true;
  desc.read_records = true;
  desc.hist_dump = true;
  desc.classify = true;
  desc.hold = true;
  desc.ref_base = 0x2000;
  desc.ref_stride = 0x8000;

  // Cell c has class c mod 4 and conducts from offset 1 (offsets -5, -2, 1, 4)
  PageObs page = make_page(desc, [](int cell, int offset, int) {
    return cell % 8 < 4 ? offset >= 1 : cell % 8 == 4;
  });
  page.class_map.assign(desc.page_beats * 2, 0);
  for (int cell = 0; cell < static_cast<int>(desc.page_beats) * 64; ++cell) {
    page.class_map[cell / 32] |= static_cast<uint64_t>(cell % 4) << (2 * (cell % 32));
  }
  const Expected expected = model.run_job(desc, wide_level(), {page, page});
  check(expected.mismatch.empty(), "layout: no mismatch");

  // Cells per page: 16384, a quarter of each class, five eighths never conduct
  // cell%8: 0..3 conduct from 1, 4 always, 5..7 never
  const uint32_t eighth = 256 * 64 / 8;
  check_equal(bin(expected.hist, 1), 2 * eighth, "layout: class A at offset 1");
  check_equal(expected.hist.b[1 + 128], 2 * eighth, "layout: class B at offset 1");
  check_equal(bin(expected.hist, -5), 2 * eighth, "layout: class A cell 4 at -5");
  check_equal(expected.hist.b[-5 + 128], 0u, "layout: class B at -5");
  check_equal(expected.hist.above_a, 0u, "layout: class A above");
  check_equal(expected.hist.above_b, 2 * eighth, "layout: class B above");
  const ReadCounts& first = expected.pages[0].counts[0];
  check_equal(first.binned_a, eighth, "layout: binned_a on read 0");
  check_equal(first.binned_other, 0u, "layout: binned_other on read 0");
  const ReadCounts& last = expected.pages[0].counts[7];
  check_equal(last.above_other, 2 * eighth, "layout: above_other");
  check_equal(expected.pages[0].counts[4].binned_other, 2 * eighth, "layout: binned_other at 1");

  // Page block of page 1
  const uint64_t window_bytes = 20480;
  const uint64_t block_bytes = window_bytes + 64 * (1 + 4 * 2);
  const uint64_t block = desc.result_base + 0x1000 + block_bytes;
  check_equal(word_at(expected, block + window_bytes),
              uint64_t{1} | (uint64_t{8} << 16) | (uint64_t{0x000010} << 32),
              "layout: page record beat 0 with row wrap");
  const uint64_t read5 = block + window_bytes + 64 + 64 * 5;
  check_equal(word_at(expected, read5),
              uint64_t{1} | (uint64_t{5} << 16) | (uint64_t{1} << 32) | (uint64_t{1} << 40),
              "layout: read record 5 beat 0");
  check_equal(word_at(expected, read5 + 8), uint64_t{5} * eighth, "layout: read record 5 counts");
  check_equal(word_at(expected, read5 + 56), uint64_t{0}, "layout: read 5 above_other");
  const uint64_t read7 = block + window_bytes + 64 + 64 * 7;
  check_equal(word_at(expected, read7 + 56), uint64_t{2} * eighth, "layout: read 7 above_other");
  check(expected.mem.count(block + block_bytes) == 0, "layout: nothing past the last block");
  check_equal(window_from_dump(expected, desc.result_base + 0x1000, 4), 0x1FBu,
              "layout: window record of an always-on cell");

  // Histogram dump and job record
  check_equal(word_at(expected, desc.result_base + 0x100 + 8 * 129),
              uint64_t{2 * eighth} | (uint64_t{2 * eighth} << 32), "layout: dump of bin 129");
  check_equal(word_at(expected, desc.result_base + 0x100 + 8 * 256),
              uint64_t{2 * eighth} << 32, "layout: dump of the above counts");
  check_equal(word_at(expected, desc.result_base),
              uint64_t{0xBEEF} | (uint64_t{3} << 21) | (uint64_t{2} << 32),
              "layout: job record beat 0");
  check_equal(word_at(expected, desc.result_base + 8), uint64_t{16}, "layout: job record beat 1");
  check_equal(word_at(expected, desc.result_base + 8 * 21), uint64_t{0}, "layout: job record end");
  const size_t words = 22 + 257 + 2 * (2560 + 8 + 64);
  check_equal(expected.mem.size(), words, "layout: number of words written");
  check_equal(expected.comp_lo, 0x0060BEEFu, "layout: completion low word");
  check(expected.check_word(desc.result_base, word_at(expected, desc.result_base)).empty(),
        "layout: check_word accepts the record");
  check(!expected.check_word(desc.result_base, 0).empty(), "layout: check_word rejects");
  check(!expected.check_word(desc.result_base - 8, 0).empty(), "layout: stray write rejected");
}

// ----------------------------------------------------------------------------
// Histogram sets across jobs
// ----------------------------------------------------------------------------
void test_sets() {
  Model model;
  Descriptor desc = base_descriptor();
  const PageObs page = make_page(desc, [](int cell, int offset, int) { return offset >= cell; });

  check_equal(model.next_set(), 0, "sets: set 0 after reset");
  Expected job = model.run_job(desc, wide_level(), {page});
  check_equal(job.set_index, 0, "sets: job 1 on set 0");
  check_equal(model.next_set(), 1, "sets: set 1 is least recently filled");
  job = model.run_job(desc, wide_level(), {page});
  check_equal(job.set_index, 1, "sets: job 2 on set 1");
  check_equal(model.next_set(), 0, "sets: back to set 0");

  desc.hold = true;
  job = model.run_job(desc, wide_level(), {page});
  check(job.set_index == 0 && job.held, "sets: job 3 holds set 0");
  check_equal(model.set_state(0), int{SET_HELD}, "sets: set 0 HELD");
  job = model.run_job(desc, wide_level(), {page});
  check(job.set_index == 1 && job.held, "sets: job 4 holds set 1");
  check_equal(model.next_set(), -1, "sets: none FREE");
  check_equal(model.set_contents(1).a[128 + 7], 1u, "sets: held contents readable");

  Descriptor bisect = base_descriptor();
  bisect.order = ORDER_BISECTING;
  bisect.step = 4;
  bisect.bisect_target = 3;
  std::vector<int> visited;
  PageObs bisect_page = make_bisect_page(bisect, wide_level(),
                                         [](int cell, int offset, int) { return offset >= cell; },
                                         visited);
  job = model.run_job(bisect, wide_level(), {bisect_page});
  check(job.mismatch.empty() && !job.set_used, "sets: bisecting job needs no set");

  model.release_set(1);
  model.release_set(1);
  check_equal(model.set_state(1), int{SET_FREE}, "sets: release of set 1");
  check_equal(model.next_set(), 1, "sets: released set taken next");
  desc.hold = false;
  job = model.run_job(desc, wide_level(), {page});
  check_equal(job.set_index, 1, "sets: job 5 on set 1");
  check_equal(model.set_state(0), int{SET_HELD}, "sets: set 0 still HELD");

  model.reset();
  check_equal(model.next_set(), 0, "sets: reset frees both");
  job = model.run_job(desc, wide_level(), {});
  check(!job.mismatch.empty(), "sets: missing page reported");
}

// ----------------------------------------------------------------------------
// Bisecting order
// ----------------------------------------------------------------------------
void test_bisect() {
  // Cell c has threshold c - 20, so the count at offset o is o + 21 clamped
  const CellFunction ramp = [](int cell, int offset, int) { return offset >= cell - 20; };
  struct Case {
    const char*      name;
    int              start;
    uint32_t         step;
    uint32_t         target;
    uint32_t         repeat;
    int              min_offset;
    int              max_offset;
    std::vector<int> visited;
    int              result;
    bool             found;
  };
  const std::vector<Case> cases = {
      {"bisect: open range", 0, 64, 32, 1, -128, 127, {0, 64, 32, 16, 8, 12, 10, 11}, 11, true},
      {"bisect: clamped high", 0, 64, 32, 2, -128, 40, {0, 40, 8, 24, 16, 12, 10, 11}, 11, true},
      {"bisect: stuck at max", 10, 16, 65, 1, -128, 20, {10, 20, 20, 20, 20, 20}, 0, false},
      {"bisect: clamped low", 0, 100, 0, 1, -50, 127,
       {0, -50, -50, -50, -50, -50, -50, -50}, -50, true},
      {"bisect: step one", -3, 1, 30, 3, -128, 127, {-3, -2}, 0, false},
      {"bisect: widest", 0, 255, 32, 1, -128, 127, {0, 127, 0, 63, 32, 17, 10, 13, 12}, 12, true},
  };
  for (const Case& item : cases) {
    Model model;
    Descriptor desc = base_descriptor();
    desc.order = ORDER_BISECTING;
    desc.start = item.start;
    desc.step = item.step;
    desc.bisect_target = item.target;
    desc.repeat = item.repeat;
    desc.read_records = true;
    LevelEntry level = wide_level();
    level.min_offset = item.min_offset;
    level.max_offset = item.max_offset;

    std::vector<int> visited;
    const PageObs page = make_bisect_page(desc, level, ramp, visited);
    const Expected expected = model.run_job(desc, level, {page});
    check(visited == item.visited, item.name);
    check(expected.mismatch.empty(), item.name);
    check_equal(expected.bisect_level, item.result, item.name);
    check_equal(expected.bisect_found, item.found, item.name);
    check_equal(expected.comp_hi & 0x1FFu,
                (static_cast<uint32_t>(item.result) & 0xFFu) | (uint32_t(item.found) << 8),
                item.name);
    check_equal(expected.mem.size(), size_t{22 + 8 + 8 * visited.size() * item.repeat},
                item.name);
    const uint64_t page_record = desc.result_base + 0x1000;
    check_equal(word_at(expected, page_record + 8),
                (static_cast<uint64_t>(item.result) & 0xFFu) | (uint64_t(item.found) << 8),
                item.name);

    // Wrong offset on the second level
    PageObs wrong = page;
    wrong.reads.at(item.repeat).offset += 1;
    Model other;
    check(!other.run_job(desc, level, {wrong}).mismatch.empty(), "bisect: wrong offset seen");
    PageObs short_page = page;
    short_page.reads.pop_back();
    check(!other.run_job(desc, level, {short_page}).mismatch.empty(), "bisect: short page seen");
  }
}

// ----------------------------------------------------------------------------
// Valley and LLR
// ----------------------------------------------------------------------------
void test_valley() {
  HistSet hist;
  for (int offset = -70; offset <= -40; ++offset) hist.a[offset + 128] = offset == -55 ? 1000 : 100;
  for (int offset = 40; offset <= 70; ++offset) hist.b[offset + 128] = offset == 55 ? 2000 : 200;
  hist.above_a = 5;
  hist.above_b = 7;
  std::vector<int> visited;
  for (int offset = -128; offset <= 127; ++offset) visited.push_back(offset);

  const LlrResult narrow = llr_unit(hist, visited, 0, 10);
  check_equal(narrow.valley, -39, "valley: width 1 lies after the A peak");
  const LlrResult result = llr_unit(hist, visited, 1, 10);
  check_equal(result.peak_a, 73, "valley: A peak");
  check_equal(result.peak_b, 183, "valley: B peak");
  check_equal(result.valley, -38, "valley: width 3");
  const int soft[kSoftLevels] = {-68, -58, -48, -38, -28, -18, -8};
  for (int k = 0; k < kSoftLevels; ++k) check_equal(result.soft[k], soft[k], "valley: soft level");
  const uint64_t sums_a[kRegions] = {300, 1000, 1900, 800, 0, 0, 0, 5};
  const uint64_t sums_b[kRegions] = {0, 0, 0, 0, 0, 0, 0, 8007};
  for (int r = 0; r < kRegions; ++r) {
    check_equal(result.sum_a[r], sums_a[r], "valley: A region sum");
    check_equal(result.sum_b[r], sums_b[r], "valley: B region sum");
  }
  check_equal(static_cast<int>(result.zero_a), 0x70, "valley: A zero flags");
  check_equal(static_cast<int>(result.zero_b), 0x7F, "valley: B zero flags");
  for (int r = 0; r < 4; ++r) check_equal(result.value[r], int16_t{32767}, "llr: B sum zero");
  for (int r = 4; r < 7; ++r) check_equal(result.value[r], int16_t{0}, "llr: both zero");
  const double ratio = std::log2(5.0 / 8007.0);
  check(std::fabs(result.exact[7] - ratio) < 1e-12, "llr: region 7 ratio");
  check(result.close(7, static_cast<int16_t>(std::lround(ratio * 256) + 15)), "llr: 15/256 off");
  check(!result.close(7, static_cast<int16_t>(std::lround(ratio * 256) + 17)), "llr: 17/256 off");
  check(!result.close(0, 32766), "llr: flagged value exact");

  // A zero, B not, and clamped soft levels
  HistSet lone;
  lone.b[0] = 9;
  lone.a[255] = 3;
  const LlrResult edge = llr_unit(lone, visited, 0, 255);
  check_equal(edge.valley, -127, "valley: index 1 lower bound");
  check_equal(edge.soft[0], -128, "valley: soft clamped low");
  check_equal(edge.soft[6], 127, "valley: soft clamped high");
  check_equal(edge.value[0], int16_t{-32768}, "llr: A sum zero");
  check_equal(edge.sum_a[7], uint64_t{0}, "llr: bin 127 not in region 7");
  check_equal(edge.sum_a[4], uint64_t{3}, "llr: bin 127 in region 4");
  check_equal(edge.sum_b[0], uint64_t{9}, "llr: bin -128 in region 0");

  // Both peaks at the low end, the smallest sum at index 0
  HistSet low_peaks;
  low_peaks.a[0] = 1;
  low_peaks.b[1] = 10;
  low_peaks.b[2] = 50;
  const LlrResult bounded = llr_unit(low_peaks, visited, 0, 1);
  check_equal(bounded.valley_index, 1, "valley: never below index 1");
  check_equal(bounded.valley, -127, "valley: offset of index 1");

  const LlrResult single = llr_unit(lone, {5}, 2, 4);
  check_equal(single.valley, 5, "valley: one level");

  // LLR through a job with saturated counts
  Model model;
  Descriptor desc = base_descriptor();
  desc.levels = 4;
  desc.start = -2;
  desc.classify = true;
  desc.llr = true;
  desc.soft_step = 1;
  PageObs page = make_page(desc, [](int cell, int offset, int) { return offset >= (cell % 4) - 2; });
  page.class_map.assign(2, 0);
  for (int cell = 0; cell < 64; ++cell) {
    page.class_map[cell / 32] |= static_cast<uint64_t>(cell < 32 ? 0 : 1) << (2 * (cell % 32));
  }
  const Expected job = model.run_job(desc, wide_level(), {page});
  check(job.mismatch.empty() && job.llr.valid, "llr job: ran");
  for (int r = 0; r < kRegions; ++r) {
    const uint64_t beat = word_at(job, desc.result_base + 8 * (3 + r / 4));
    const int16_t value = static_cast<int16_t>(beat >> (16 * (r % 4)));
    check(job.check_llr_register(r, static_cast<uint16_t>(value)).empty(), "llr job: register");
  }
  check_equal(job.comp_hi >> 9 & 1u, 1u, "llr job: valley valid");
  check_equal(model.llr_registers().valley, job.llr.valley, "llr job: registers kept");
}

// ----------------------------------------------------------------------------
// Descriptor checks and other endings
// ----------------------------------------------------------------------------
void test_checks() {
  Model model;
  const LevelEntry level = wide_level();
  Descriptor good = base_descriptor();
  check(model.descriptor_valid(good, level), "checks: base descriptor valid");

  uint32_t words[12];
  good.to_words(words);
  Descriptor copy = Descriptor::from_words(words);
  uint32_t again[12];
  copy.to_words(again);
  bool same = true;
  for (int i = 0; i < 12; ++i) same = same && words[i] == again[i];
  check(same, "checks: word round trip");

  const std::vector<std::pair<const char*, std::function<void(Descriptor&)>>> faults = {
      {"level of SLC", [](Descriptor& d) { d.level = 1; }},
      {"order 3", [](Descriptor& d) { d.order = 3; }},
      {"levels past +127", [](Descriptor& d) { d.start = 121; }},
      {"descending below -128", [](Descriptor& d) { d.order = 1; d.start = -122; }},
      {"repeat 17", [](Descriptor& d) { d.repeat = 17; }},
      {"page_beats 2561", [](Descriptor& d) { d.page_beats = 2561; }},
      {"window past page", [](Descriptor& d) { d.window = true; d.page_beats = 255; }},
      {"llr without classify", [](Descriptor& d) { d.llr = true; }},
      {"bisect with hold", [](Descriptor& d) { d.order = 2; d.hold = true; }},
      {"unaligned base", [](Descriptor& d) { d.result_base = 4; }},
      {"unaligned stride", [](Descriptor& d) { d.classify = true; d.ref_stride = 12; }},
  };
  for (const auto& fault : faults) {
    Descriptor desc = good;
    fault.second(desc);
    const Expected expected = model.run_job(desc, level, {});
    check(expected.status == STATUS_INVALID_DESCRIPTOR, fault.first);
  }
  Descriptor edge = good;
  edge.start = 120;
  check(model.descriptor_valid(edge, level), "checks: last level at +127");
  LevelEntry narrow = level;
  narrow.max_offset = 6;
  check(!model.descriptor_valid(good, narrow), "checks: vendor range");

  const Expected invalid = model.invalid_job(good);
  check_equal(invalid.comp_lo, 0x00011234u, "checks: invalid completion");
  const Expected flushed = model.flush_job(good);
  check_equal(flushed.comp_lo, 0x00031234u, "checks: flushed completion");

  // PHY error after three reads of page 1
  Descriptor desc = good;
  desc.pages = 3;
  desc.read_records = true;
  desc.hist_dump = true;
  const PageObs page = make_page(desc, [](int cell, int offset, int) { return offset >= cell; });
  PageObs partial = page;
  partial.reads.resize(3);
  const Expected failed = model.run_job_failed(desc, level, {page, partial}, STATUS_PHY_LENGTH);
  check(failed.mismatch.empty(), "failed: no mismatch");
  check_equal(failed.pages_done, 1u, "failed: pages done");
  check_equal(failed.reads_done, 11u, "failed: reads done");
  check_equal(failed.mem.size(), size_t{22 + 9 * 8 + 3 * 8}, "failed: records written");
  check_equal(failed.comp_lo, 0x00251234u, "failed: completion");
  check_equal(bin(failed.hist, 0), 2u, "failed: bins of completed reads");

  const Expected aborted = model.abort_job(desc, level, {page, partial}, true);
  check(!aborted.mem_complete && !aborted.hist_known, "aborted: contents undefined");
  check(aborted.mem.count(desc.result_base) == 0, "aborted: no job record");
  check_equal(aborted.comp_lo, 0x00221234u | (1u << 20), "aborted: completion");
}

// ----------------------------------------------------------------------------
// Polarity and encodings
// ----------------------------------------------------------------------------
void test_tables() {
  LevelEntry entry;
  entry.field_width = 5;
  entry.bit_pos = 2;
  entry.const_bits = 0x83;
  entry.encoding = 0;
  check_equal(static_cast<int>(entry.encode_offset(-3)), 0xF7, "encode: two's complement");
  entry.encoding = 1;
  check_equal(static_cast<int>(entry.encode_offset(-3)), 0xCF, "encode: sign-magnitude");
  entry.encoding = 2;
  check_equal(static_cast<int>(entry.encode_offset(-3)), 0xB7, "encode: offset binary");
  check_equal(level_table_index(3, 14), 25, "tables: last QLC level");
  check_equal(level_table_index(1, 3), -1, "tables: MLC has three levels");

  Model model;
  Descriptor desc = base_descriptor();
  LevelEntry inverted = wide_level();
  inverted.polarity = true;
  const CellFunction conducts = [](int cell, int offset, int) { return offset >= cell; };
  const Expected expected = model.run_job(desc, inverted, {make_page(desc, conducts, true)});
  check_equal(bin(expected.hist, 3), 1u, "polarity: inverted data");
}

// ----------------------------------------------------------------------------
// Full-size sweep time
// ----------------------------------------------------------------------------
void test_speed() {
  Model model;
  Descriptor desc = base_descriptor();
  desc.pages = 3;
  desc.page_beats = 2560;
  desc.levels = 256;
  desc.repeat = 3;
  desc.start = -128;
  desc.read_records = true;
  desc.window = true;

  std::mt19937_64 random(3);
  std::vector<PageObs> pages(3);
  std::vector<uint64_t> base(desc.page_beats);
  for (auto& word : base) word = random();
  for (PageObs& page : pages) {
    for (int level = 0; level < 256; ++level) {
      for (int r = 0; r < 3; ++r) {
        ReadObs read;
        read.offset = level - 128;
        read.beats.resize(desc.page_beats);
        for (uint32_t beat = 0; beat < desc.page_beats; ++beat) {
          read.beats[beat] = base[beat] ^ (random() & random() & random());
        }
        page.reads.push_back(std::move(read));
      }
    }
  }

  const auto start = std::chrono::steady_clock::now();
  const Expected expected = model.run_job(desc, wide_level(), pages);
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  check(expected.mismatch.empty(), "speed: no mismatch");
  uint64_t total = expected.hist.above_a;
  for (int b = 0; b < kBins; ++b) total += expected.hist.a[b];
  check_equal(total, uint64_t{3} * 2560 * 64, "speed: histogram sums to cells sampled");
  std::printf("full-size job modelled in %.2f s\n", seconds);
  check(seconds < 20.0, "speed: full-size job within 20 s");
}

}  // namespace

int main() {
  test_erased();
  test_non_monotonic();
  test_orders_agree();
  test_descending_repeat();
  test_layout();
  test_sets();
  test_bisect();
  test_valley();
  test_checks();
  test_tables();
  test_speed();

  std::printf("%d checks, %d failures\n", checks, failures);
  if (failures != 0 || checks == 0) {
    std::printf("model self-test FAILED\n");
    return 1;
  }
  std::printf("model self-test passed\n");
  return 0;
}
