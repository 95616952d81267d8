// ============================================================================
// model_cli.cpp
// Command-line front end to the LLR and valley model
// ============================================================================

#include "ryg_model.h"

#include <cstdio>
#include <iostream>
#include <sstream>
#include <string>

// Reads one case per line:
//   valley_width soft_step n v_0 .. v_(n-1) A_0 .. A_255 B_0 .. B_255 above_a above_b
// and prints one result line per case:
//   valley valley_index soft_0..6 sum_a_0..7 sum_b_0..7 zero_a zero_b exact_0..7 value_0..7
// A line that does not parse stops the run with exit code 2.

namespace {

bool read_case(const std::string& line, ryg::HistSet& hist, std::vector<int>& visited,
               uint32_t& valley_width, uint32_t& soft_step) {
  std::istringstream input(line);
  long long value = 0;
  long long count = 0;
  if (!(input >> value) || value < 0 || value > 3) return false;
  valley_width = static_cast<uint32_t>(value);
  if (!(input >> value) || value < 0 || value > 255) return false;
  soft_step = static_cast<uint32_t>(value);
  if (!(input >> count) || count < 1 || count > 256) return false;

  visited.clear();
  for (long long i = 0; i < count; ++i) {
    if (!(input >> value) || value < -128 || value > 127) return false;
    visited.push_back(static_cast<int>(value));
  }

  hist.clear();
  for (int context = 0; context < 2; ++context) {
    uint32_t* bins = context == 0 ? hist.a : hist.b;
    for (int bin = 0; bin < ryg::kBins; ++bin) {
      if (!(input >> value) || value < 0 || value > 0xFFFFFFFFll) return false;
      bins[bin] = static_cast<uint32_t>(value);
    }
  }
  for (uint32_t* above : {&hist.above_a, &hist.above_b}) {
    if (!(input >> value) || value < 0 || value > 0xFFFFFFFFll) return false;
    *above = static_cast<uint32_t>(value);
  }

  std::string rest;
  return !(input >> rest);
}

}  // namespace

int main() {
  std::string line;
  long line_number = 0;
  ryg::HistSet hist;
  std::vector<int> visited;

  while (std::getline(std::cin, line)) {
    ++line_number;
    if (line.empty()) continue;

    uint32_t valley_width = 0;
    uint32_t soft_step = 0;
    if (!read_case(line, hist, visited, valley_width, soft_step)) {
      std::fprintf(stderr, "model_cli: line %ld does not parse\n", line_number);
      return 2;
    }

    const ryg::LlrResult result = ryg::llr_unit(hist, visited, valley_width, soft_step);
    std::printf("%d %d", result.valley, result.valley_index);
    for (int k = 0; k < ryg::kSoftLevels; ++k) std::printf(" %d", result.soft[k]);
    for (int r = 0; r < ryg::kRegions; ++r) {
      std::printf(" %llu", static_cast<unsigned long long>(result.sum_a[r]));
    }
    for (int r = 0; r < ryg::kRegions; ++r) {
      std::printf(" %llu", static_cast<unsigned long long>(result.sum_b[r]));
    }
    std::printf(" %u %u", result.zero_a, result.zero_b);
    for (int r = 0; r < ryg::kRegions; ++r) std::printf(" %.17g", result.exact[r]);
    for (int r = 0; r < ryg::kRegions; ++r) std::printf(" %d", result.value[r]);
    std::printf("\n");
  }
  return 0;
}
