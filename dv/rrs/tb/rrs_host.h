// ============================================================================
// rrs_host.h
// Request driver and completion sink of the host side
// ============================================================================

#ifndef RRS_HOST_H
#define RRS_HOST_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "ryg_rrs_model.h"
#include "tb_log.h"
#include "tb_rng.h"

namespace tb::rrs {

using DescWords = std::array<uint32_t, 3>;

DescWords pack_request(const RrsRequest& request);
RrsCompletion unpack_completion(uint64_t entry);

// ----------------------------------------------------------------------------
// Request stream
// ----------------------------------------------------------------------------
class RequestDriver {
 public:
  explicit RequestDriver(uint64_t seed) : rng_(mix_seed(seed, 0x726571ull)) {}

  void drive(bool& valid, DescWords& words);
  // True when the presented request transferred at this edge
  bool step(bool ready, bool in_reset, RrsRequest& taken);

  std::deque<RrsRequest> queue;
  double gap_probability = 0.3;  // chance of an idle cycle before each request
  bool paused = false;           // no new request is presented
  bool presenting() const { return presenting_; }

 private:
  Rng rng_;
  bool presenting_ = false;
  bool valid_ = false;
};

// ----------------------------------------------------------------------------
// Completion stream
// ----------------------------------------------------------------------------
class CompletionSink {
 public:
  CompletionSink(uint64_t seed, const uint64_t* cycle, ErrorLog* errors)
      : rng_(mix_seed(seed, 0x636D70ull)), cycle_(cycle), errors_(errors) {}

  bool drive();
  // True when a completion transferred at this edge
  bool step(bool valid, uint64_t entry, bool in_reset, RrsCompletion& taken);

  double ready_probability = 0.7;
  bool stalled = false;  // cmp_ready held low

  struct Record {
    uint64_t cycle = 0;
    RrsCompletion completion;
  };
  std::vector<Record> taken;

 private:
  Rng rng_;
  const uint64_t* cycle_;
  ErrorLog* errors_;
  bool ready_ = false;
  bool held_ = false;
  uint64_t held_entry_ = 0;
};

}  // namespace tb::rrs

#endif
