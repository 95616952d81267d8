// ============================================================================
// rrs_host.cpp
// Request driver and completion sink of the host side
// ============================================================================

#include "rrs_host.h"

#include "ryg_rrs_regs.h"

namespace tb::rrs {

// ----------------------------------------------------------------------------
// Packing
// ----------------------------------------------------------------------------
namespace {

void put_field(DescWords& words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit)
    if ((value >> bit) & 1) words[(lsb + bit) / 32] |= 1u << ((lsb + bit) % 32);
}

}  // namespace

DescWords pack_request(const RrsRequest& request) {
  DescWords words{};
  put_field(words, RYG_RRS_REQ_TAG_LSB, RYG_RRS_REQ_TAG_WIDTH, request.tag);
  put_field(words, RYG_RRS_REQ_TARGET_LSB, RYG_RRS_REQ_TARGET_WIDTH,
            static_cast<uint64_t>(request.die));
  put_field(words, RYG_RRS_REQ_ROW_LSB, RYG_RRS_REQ_ROW_WIDTH, request.row);
  put_field(words, RYG_RRS_REQ_COLUMN_LSB, RYG_RRS_REQ_COLUMN_WIDTH, request.column);
  put_field(words, RYG_RRS_REQ_BEATS_LSB, RYG_RRS_REQ_BEATS_WIDTH,
            static_cast<uint64_t>(request.beats));
  put_field(words, RYG_RRS_REQ_PAGE_TYPE_LSB, RYG_RRS_REQ_PAGE_TYPE_WIDTH,
            static_cast<uint64_t>(request.page_type));
  put_field(words, RYG_RRS_REQ_GROUP_LSB, RYG_RRS_REQ_GROUP_WIDTH,
            static_cast<uint64_t>(request.group));
  put_field(words, RYG_RRS_REQ_LLR_TABLE_LSB, RYG_RRS_REQ_LLR_TABLE_WIDTH,
            static_cast<uint64_t>(request.llr_table));
  put_field(words, RYG_RRS_REQ_HARD_LIMIT_LSB, RYG_RRS_REQ_HARD_LIMIT_WIDTH,
            static_cast<uint64_t>(request.hard_limit));
  put_field(words, RYG_RRS_REQ_SOFT_ENABLE_LSB, 1, request.soft_enable ? 1 : 0);
  return words;
}

RrsCompletion unpack_completion(uint64_t entry) {
  RrsCompletion completion;
  completion.tag = static_cast<uint8_t>(RYG_RRS_CMP_TAG(entry));
  completion.status = static_cast<int>(RYG_RRS_CMP_STATUS(entry));
  completion.attempts = static_cast<int>(RYG_RRS_CMP_ATTEMPTS(entry));
  completion.step = static_cast<int>(RYG_RRS_CMP_STEP(entry));
  completion.soft_started = RYG_RRS_CMP_SOFT_STARTED(entry) != 0;
  completion.info = static_cast<uint16_t>(RYG_RRS_CMP_INFO(entry));
  return completion;
}

// ----------------------------------------------------------------------------
// Request driver
// ----------------------------------------------------------------------------
void RequestDriver::drive(bool& valid, DescWords& words) {
  if (!presenting_ && !paused && !queue.empty() && !rng_.chance(gap_probability))
    presenting_ = true;
  valid_ = presenting_;
  valid = valid_;
  words = presenting_ ? pack_request(queue.front()) : DescWords{};
}

bool RequestDriver::step(bool ready, bool in_reset, RrsRequest& taken) {
  if (!valid_ || !ready || in_reset) return false;
  taken = queue.front();
  queue.pop_front();
  presenting_ = false;
  return true;
}

// ----------------------------------------------------------------------------
// Completion sink
// ----------------------------------------------------------------------------
bool CompletionSink::drive() {
  ready_ = !stalled && rng_.chance(ready_probability);
  return ready_;
}

bool CompletionSink::step(bool valid, uint64_t entry, bool in_reset, RrsCompletion& got) {
  if (in_reset) {
    held_ = false;
    return false;
  }
  if (held_ && (!valid || entry != held_entry_))
    errors_->add("completion", format("cycle %llu: completion %010llX %s before its transfer",
                                      static_cast<unsigned long long>(*cycle_),
                                      static_cast<unsigned long long>(held_entry_),
                                      valid ? "changed" : "withdrawn"));
  if (!valid) {
    held_ = false;
    return false;
  }
  if (!ready_) {
    held_ = true;
    held_entry_ = entry;
    return false;
  }
  held_ = false;
  got = unpack_completion(entry);
  taken.push_back({*cycle_, got});
  return true;
}

}  // namespace tb::rrs
