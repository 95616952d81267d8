// ============================================================================
// axi_memory.h
// Sparse AXI4 slave memory with back-pressure and protocol checks
// ============================================================================

#ifndef AXI_MEMORY_H
#define AXI_MEMORY_H

#include <cstdint>
#include <deque>
#include <unordered_map>
#include <unordered_set>
#include <utility>
#include <vector>

#include "tb_log.h"
#include "tb_rng.h"

namespace tb {

struct AxiIn {
  bool awvalid = false;
  uint64_t awaddr = 0;
  unsigned awlen = 0, awsize = 0, awburst = 0, awcache = 0, awprot = 0, awid = 0;
  bool wvalid = false;
  uint64_t wdata = 0;
  unsigned wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint64_t araddr = 0;
  unsigned arlen = 0, arsize = 0, arburst = 0, arcache = 0, arprot = 0, arid = 0;
  bool rready = false;
};

struct AxiOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  unsigned bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint64_t rdata = 0;
  unsigned rresp = 0;
  bool rlast = false;
};

struct AxiWrite {
  uint64_t cycle;
  uint64_t address;
  uint64_t data;
};

// Write-channel dependencies that AXI4 allows a slave (A3.3.1)
enum class AwReadyRule {
  kFree,         // AWREADY drawn with no dependency
  kAfterWValid,  // AWREADY only once WVALID of the burst has been seen
  kAfterWLast    // AWREADY only once every W beat of the burst has been taken
};
enum class WReadyRule {
  kFree,         // WREADY drawn with no dependency
  kAfterAwValid  // WREADY only once AWVALID of the beat's burst has been seen
};

struct AxiErrorBeat {
  uint64_t cycle;    // transfer of the response or read beat
  uint64_t address;  // burst address of a write, beat address of a read
  unsigned resp;
};

class AxiMemory {
 public:
  AxiMemory(uint64_t seed, const uint64_t* cycle, ErrorLog* errors);

  void drive(AxiOut& out);
  void step(const AxiIn& in, bool in_reset);

  // Back door
  uint64_t read(uint64_t address) const;
  bool written(uint64_t address) const { return words_.count(address >> 3) != 0; }
  // True when a write burst from the block stored the word at or after cycle
  uint64_t write_cycle(uint64_t address) const {
    auto found = write_cycle_.find(address >> 3);
    return found == write_cycle_.end() ? 0 : found->second;
  }
  bool written_since(uint64_t address, uint64_t since) const {
    auto found = write_cycle_.find(address >> 3);
    return found != write_cycle_.end() && found->second >= since;
  }
  // True when the word lies in an error range or in a burst that got SLVERR
  bool write_failed(uint64_t address) const {
    return error_at(address, true) || failed_words_.count(address >> 3) != 0;
  }
  void write(uint64_t address, uint64_t data) { words_[address >> 3] = data; }
  void write_block(uint64_t address, const std::vector<uint64_t>& data);
  void clear() {
    words_.clear();
    write_cycle_.clear();
    failed_words_.clear();
  }
  // Bursts touching the range get SLVERR, or DECERR with decode_error
  void add_error_range(uint64_t first, uint64_t last, bool on_write, bool on_read,
                       bool decode_error = false) {
    errors_at_.push_back({first, last, on_write, on_read, decode_error});
  }
  void clear_error_ranges() { errors_at_.clear(); }

  // Traffic shaping. Zero ready probabilities are not allowed.
  double aw_ready_probability = 0.7;
  double w_ready_probability = 0.8;
  double ar_ready_probability = 0.7;
  double r_valid_probability = 0.8;
  int b_latency_min = 1, b_latency_max = 12;
  int r_latency_min = 2, r_latency_max = 16;
  AwReadyRule aw_ready_rule = AwReadyRule::kFree;
  WReadyRule w_ready_rule = WReadyRule::kFree;
  void responsive() {
    aw_ready_probability = w_ready_probability = ar_ready_probability = 1.0;
    r_valid_probability = 1.0;
    b_latency_min = b_latency_max = 1;
    r_latency_min = r_latency_max = 2;
  }

  // Logs and figures
  std::vector<AxiWrite> write_log;
  std::vector<uint64_t> error_responses;  // cycles of SLVERR and DECERR write responses
  std::vector<AxiErrorBeat> write_errors;  // the same responses with their bursts
  std::vector<AxiErrorBeat> read_errors;   // read beats with SLVERR or DECERR
  uint64_t read_bursts = 0;
  uint64_t write_bursts = 0;
  int max_writes_outstanding = 0;
  int max_reads_outstanding = 0;
  uint64_t bursts_w_first = 0;   // AW taken after a W beat of its burst
  uint64_t bursts_aw_first = 0;  // AW taken before any W beat of its burst
  bool idle() const {
    return aw_.empty() && w_.empty() && b_.empty() && ar_.empty() && writes_outstanding_ == 0;
  }
  int writes_outstanding() const { return writes_outstanding_; }
  int reads_outstanding() const { return static_cast<int>(ar_.size()); }
  // W beats of a burst whose last beat has not transferred yet
  int w_beats_open() const { return static_cast<int>(w_open_.size()); }
  // Cycle of the next write response, 0 when none is queued
  uint64_t next_response_due() const { return b_.empty() ? 0 : b_.front().due; }
  // Cycles in a row with AWVALID or WVALID high and no AW or W transfer
  uint64_t write_wait_cycles() const { return write_wait_cycles_; }
  bool aw_presented() const { return last_.awvalid; }
  bool w_presented() const { return last_.wvalid; }

 private:
  struct Burst {
    uint64_t address;
    unsigned len;
  };
  struct Response {
    uint64_t due;
    unsigned resp;
    uint64_t address;
  };
  struct ReadBurst {
    uint64_t address;
    unsigned len;
    unsigned beat;
    uint64_t due;
  };
  struct ErrorRange {
    uint64_t first, last;
    bool on_write, on_read;
    bool decode_error;
  };

  void error(const std::string& message);
  void check_address(const char* channel, uint64_t address, unsigned len, unsigned size,
                     unsigned burst, unsigned cache, unsigned prot, unsigned id);
  bool error_at(uint64_t address, bool write) const { return error_resp(address, write) != 0; }
  unsigned error_resp(uint64_t address, bool write) const;
  void pair_bursts();

  Rng rng_;
  const uint64_t* cycle_;
  ErrorLog* errors_;
  std::unordered_map<uint64_t, uint64_t> words_;
  std::unordered_map<uint64_t, uint64_t> write_cycle_;
  std::unordered_set<uint64_t> failed_words_;
  std::vector<ErrorRange> errors_at_;

  std::deque<Burst> aw_;
  std::deque<std::vector<uint64_t>> w_;
  std::vector<uint64_t> w_open_;
  std::deque<Response> b_;
  std::deque<ReadBurst> ar_;
  int writes_outstanding_ = 0;

  // Write bursts counted since reset, for the ready rules
  uint64_t aw_taken_ = 0;
  uint64_t w_bursts_taken_ = 0;
  uint64_t write_wait_cycles_ = 0;

  AxiOut out_;
  bool hold_aw_ = false, hold_w_ = false, hold_ar_ = false;
  AxiIn last_;
};

}  // namespace tb

#endif
