// ============================================================================
// ryg_llr.cpp
// Valley, soft levels, region sums and LLRs
// ============================================================================

#include "ryg_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace ryg {

namespace {

int clamp_code(long value) {
  return static_cast<int>(std::min(127L, std::max(-128L, value)));
}

}  // namespace

// ----------------------------------------------------------------------------
// LLR unit
// ----------------------------------------------------------------------------
LlrResult llr_unit(const HistSet& hist, const std::vector<int>& visited_offsets,
                   uint32_t valley_width, uint32_t soft_step) {
  LlrResult result;
  std::vector<int> visited(visited_offsets);
  std::sort(visited.begin(), visited.end());
  visited.erase(std::unique(visited.begin(), visited.end()), visited.end());
  const int count = static_cast<int>(visited.size());
  if (count == 0) return result;

  // Peaks
  std::vector<uint64_t> bins_a(count);
  std::vector<uint64_t> bins_b(count);
  for (int j = 0; j < count; ++j) {
    bins_a[j] = hist.a[visited[j] + 128];
    bins_b[j] = hist.b[visited[j] + 128];
  }
  int peak_a = 0;
  int peak_b = 0;
  for (int j = 1; j < count; ++j) {
    if (bins_a[j] > bins_a[peak_a]) peak_a = j;
    if (bins_b[j] > bins_b[peak_b]) peak_b = j;
  }
  result.peak_a = peak_a;
  result.peak_b = peak_b;

  // Valley
  int valley_index = 0;
  if (count > 1) {
    const int half = static_cast<int>(valley_width);
    const int low = std::max(std::min(peak_a, peak_b), 1);
    const int high = std::max(std::max(peak_a, peak_b), 1);
    uint64_t best = 0;
    for (int j = low; j <= high; ++j) {
      uint64_t sum = 0;
      for (int k = j - half; k <= j + half; ++k) {
        if (k >= 0 && k < count) sum += bins_a[k] + bins_b[k];
      }
      if (j == low || sum < best) {
        best = sum;
        valley_index = j;
      }
    }
  }
  result.valley_index = valley_index;
  result.valley = visited[valley_index];

  // Soft levels
  for (int k = 0; k < kSoftLevels; ++k) {
    result.soft[k] = clamp_code(static_cast<long>(result.valley) +
                                static_cast<long>(k - 3) * static_cast<long>(soft_step));
  }

  // Region sums
  for (int bin = 0; bin < kBins; ++bin) {
    const int offset = bin - 128;
    int region = 0;
    for (int k = 0; k < kSoftLevels; ++k) {
      if (result.soft[k] < offset) ++region;
    }
    result.sum_a[region] += hist.a[bin];
    result.sum_b[region] += hist.b[bin];
  }
  result.sum_a[kRegions - 1] += hist.above_a;
  result.sum_b[kRegions - 1] += hist.above_b;

  // LLR per region
  for (int region = 0; region < kRegions; ++region) {
    const uint64_t sum_a = result.sum_a[region];
    const uint64_t sum_b = result.sum_b[region];
    if (sum_a == 0) result.zero_a |= static_cast<uint8_t>(1u << region);
    if (sum_b == 0) result.zero_b |= static_cast<uint8_t>(1u << region);
    if (sum_a != 0 && sum_b != 0) {
      const double exact = std::log2(static_cast<double>(sum_a)) -
                           std::log2(static_cast<double>(sum_b));
      const long scaled = std::lround(exact * 256.0);
      result.exact[region] = exact;
      result.value[region] = static_cast<int16_t>(std::min(32767L, std::max(-32768L, scaled)));
    } else if (sum_a != 0) {
      result.value[region] = kLlrPositiveLimit;
    } else if (sum_b != 0) {
      result.value[region] = kLlrNegativeLimit;
    } else {
      result.value[region] = 0;
    }
  }

  result.valid = true;
  return result;
}

bool LlrResult::close(int region, int16_t observed) const {
  if (region < 0 || region >= kRegions) return false;
  const bool flag_a = (zero_a >> region) & 1u;
  const bool flag_b = (zero_b >> region) & 1u;
  if (flag_a || flag_b) return observed == value[region];
  return std::fabs(static_cast<double>(observed) / 256.0 - exact[region]) <= 1.0 / 16.0;
}

// ----------------------------------------------------------------------------
// Completion entry
// ----------------------------------------------------------------------------
void Completion::pack(uint32_t& lo, uint32_t& hi) const {
  lo = (job_id & 0xFFFFu) | ((static_cast<uint32_t>(status) & 0xFu) << 16) |
       ((static_cast<uint32_t>(set_index) & 1u) << 20) | (uint32_t(set_used) << 21) |
       (uint32_t(held) << 22) | (uint32_t(saturated) << 23) |
       ((valley_valid ? static_cast<uint32_t>(valley) & 0xFFu : 0u) << 24);
  hi = (static_cast<uint32_t>(bisect_level) & 0xFFu) | (uint32_t(bisect_found) << 8) |
       (uint32_t(valley_valid) << 9) | ((pages_done & 0xFFFFu) << 16);
}

Completion Completion::unpack(uint32_t lo, uint32_t hi) {
  Completion entry;
  entry.job_id = lo & 0xFFFFu;
  entry.status = static_cast<int>((lo >> 16) & 0xFu);
  entry.set_index = static_cast<int>((lo >> 20) & 1u);
  entry.set_used = (lo >> 21) & 1u;
  entry.held = (lo >> 22) & 1u;
  entry.saturated = (lo >> 23) & 1u;
  entry.valley = static_cast<int8_t>((lo >> 24) & 0xFFu);
  entry.bisect_level = static_cast<int8_t>(hi & 0xFFu);
  entry.bisect_found = (hi >> 8) & 1u;
  entry.valley_valid = (hi >> 9) & 1u;
  entry.pages_done = (hi >> 16) & 0xFFFFu;
  return entry;
}

// ----------------------------------------------------------------------------
// Memory and register checks
// ----------------------------------------------------------------------------
std::string Expected::check_word(uint64_t address, uint64_t observed) const {
  char text[160];
  const auto found = mem.find(address);
  if (found == mem.end()) {
    std::snprintf(text, sizeof text, "unexpected write at 0x%012llx: 0x%016llx",
                  static_cast<unsigned long long>(address),
                  static_cast<unsigned long long>(observed));
    return text;
  }

  uint64_t exact_mask = ~0ull;
  for (const LlrField& field : llr_fields) {
    if (field.address != address) continue;
    exact_mask &= ~(0xFFFFull << field.lsb);
    const int16_t value = static_cast<int16_t>((observed >> field.lsb) & 0xFFFFu);
    if (!llr.close(field.region, value)) {
      std::snprintf(text, sizeof text,
                    "LLR %d at 0x%012llx is %d, expected %.4f (model %d)", field.region,
                    static_cast<unsigned long long>(address), value,
                    llr.exact[field.region] * 256.0, llr.value[field.region]);
      return text;
    }
  }

  if ((observed & exact_mask) != (found->second & exact_mask)) {
    std::snprintf(text, sizeof text, "word at 0x%012llx is 0x%016llx, expected 0x%016llx",
                  static_cast<unsigned long long>(address),
                  static_cast<unsigned long long>(observed),
                  static_cast<unsigned long long>(found->second));
    return text;
  }
  return std::string();
}

std::string Expected::check_llr_register(int region, uint32_t observed) const {
  char text[120];
  const int16_t value = static_cast<int16_t>(observed & 0xFFFFu);
  if ((observed >> 16) != 0 || !llr.close(region, value)) {
    std::snprintf(text, sizeof text, "LLR_%d is 0x%08x, expected %.4f (model %d)", region,
                  observed, llr.exact[region] * 256.0, llr.value[region]);
    return text;
  }
  return std::string();
}

}  // namespace ryg
