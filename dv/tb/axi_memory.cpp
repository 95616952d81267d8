// ============================================================================
// axi_memory.cpp
// Sparse AXI4 slave memory with back-pressure and protocol checks
// ============================================================================

#include "axi_memory.h"

namespace tb {

constexpr unsigned kRespOkay = 0;
constexpr unsigned kRespSlaveError = 2;
constexpr unsigned kRespDecodeError = 3;
constexpr int kWriteOutstandingLimit = 8;
constexpr int kReadOutstandingLimit = 4;

AxiMemory::AxiMemory(uint64_t seed, const uint64_t* cycle, ErrorLog* errors)
    : rng_(mix_seed(seed, 0x617869ull)), cycle_(cycle), errors_(errors) {}

void AxiMemory::error(const std::string& message) {
  errors_->add("axi", format("cycle %llu: %s", static_cast<unsigned long long>(*cycle_),
                             message.c_str()));
}

uint64_t AxiMemory::read(uint64_t address) const {
  auto found = words_.find(address >> 3);
  return found == words_.end() ? 0 : found->second;
}

void AxiMemory::write_block(uint64_t address, const std::vector<uint64_t>& data) {
  for (size_t word = 0; word < data.size(); ++word) write(address + 8 * word, data[word]);
}

unsigned AxiMemory::error_resp(uint64_t address, bool write) const {
  for (const auto& range : errors_at_)
    if (address >= range.first && address <= range.last && (write ? range.on_write : range.on_read))
      return range.decode_error ? kRespDecodeError : kRespSlaveError;
  return kRespOkay;
}

// ----------------------------------------------------------------------------
// Outputs of this cycle
// ----------------------------------------------------------------------------
void AxiMemory::drive(AxiOut& out) {
  // The ready rules see what the block presented up to the cycle before. The
  // draws come first so that a run without rules keeps its random sequence.
  const bool w_open = w_bursts_taken_ == aw_taken_ && (hold_w_ || !w_open_.empty());
  bool aw_allowed = true;
  if (aw_ready_rule == AwReadyRule::kAfterWValid)
    aw_allowed = w_bursts_taken_ > aw_taken_ || w_open;
  else if (aw_ready_rule == AwReadyRule::kAfterWLast)
    aw_allowed = w_bursts_taken_ > aw_taken_;
  const bool w_allowed = w_ready_rule == WReadyRule::kFree || aw_taken_ > w_bursts_taken_ ||
                         (aw_taken_ == w_bursts_taken_ && hold_aw_);
  out_.awready = rng_.chance(aw_ready_probability) && aw_allowed;
  out_.wready = rng_.chance(w_ready_probability) && w_allowed;
  out_.arready = rng_.chance(ar_ready_probability);

  out_.bvalid = !b_.empty() && b_.front().due <= *cycle_;
  out_.bresp = out_.bvalid ? b_.front().resp : 0;

  // A presented R beat stays presented until it transfers
  const bool r_due = !ar_.empty() && ar_.front().due <= *cycle_;
  if (!(out_.rvalid && r_due)) out_.rvalid = r_due && rng_.chance(r_valid_probability);
  if (out_.rvalid) {
    const ReadBurst& burst = ar_.front();
    const uint64_t address = burst.address + 8ull * burst.beat;
    out_.rdata = read(address);
    out_.rresp = error_resp(address, false);
    out_.rlast = burst.beat == burst.len;
  } else {
    out_.rdata = 0;
    out_.rresp = 0;
    out_.rlast = false;
  }
  out = out_;
}

// ----------------------------------------------------------------------------
// Clock edge
// ----------------------------------------------------------------------------
void AxiMemory::check_address(const char* channel, uint64_t address, unsigned len, unsigned size,
                              unsigned burst, unsigned cache, unsigned prot, unsigned id) {
  if (address % 8) error(format("%s address %llx not 8-byte aligned", channel,
                                static_cast<unsigned long long>(address)));
  if (size != 3) error(format("%s size %u", channel, size));
  if (burst != 1) error(format("%s burst type %u", channel, burst));
  if (len > 15) error(format("%s len %u", channel, len));
  if (cache != 3) error(format("%s cache %x", channel, cache));
  if (prot != 0) error(format("%s prot %x", channel, prot));
  if (id != 0) error(format("%s id %x", channel, id));
  if ((address & 0xFFF) + 8ull * (len + 1) > 0x1000)
    error(format("%s burst at %llx len %u crosses 4 KB", channel,
                 static_cast<unsigned long long>(address), len));
}

void AxiMemory::pair_bursts() {
  while (!aw_.empty() && !w_.empty()) {
    const Burst burst = aw_.front();
    const std::vector<uint64_t> beats = w_.front();
    aw_.pop_front();
    w_.pop_front();
    if (beats.size() != burst.len + 1)
      error(format("burst at %llx len %u carried wlast on beat %zu",
                   static_cast<unsigned long long>(burst.address), burst.len, beats.size()));
    unsigned resp = kRespOkay;
    for (size_t beat = 0; beat < beats.size() && resp == kRespOkay; ++beat)
      resp = error_resp(burst.address + 8 * beat, true);
    const bool failed = resp != kRespOkay;
    if (failed) {
      for (size_t beat = 0; beat < beats.size(); ++beat)
        failed_words_.insert((burst.address >> 3) + beat);
    } else {
      for (size_t beat = 0; beat < beats.size(); ++beat) {
        write(burst.address + 8 * beat, beats[beat]);
        write_cycle_[(burst.address >> 3) + beat] = *cycle_;
        write_log.push_back({*cycle_, burst.address + 8 * beat, beats[beat]});
      }
    }
    const uint64_t latency = static_cast<uint64_t>(rng_.range(b_latency_min, b_latency_max));
    b_.push_back({*cycle_ + latency, resp, burst.address});
  }
}

void AxiMemory::step(const AxiIn& in, bool in_reset) {
  // The interconnect is reset with the block
  if (in_reset) {
    aw_.clear();
    w_.clear();
    w_open_.clear();
    b_.clear();
    ar_.clear();
    writes_outstanding_ = 0;
    aw_taken_ = w_bursts_taken_ = 0;
    write_wait_cycles_ = 0;
    out_ = AxiOut();
    hold_aw_ = hold_w_ = hold_ar_ = false;
    last_ = in;
    return;
  }

  // Valid and payload stable until ready
  if (hold_aw_ && (!in.awvalid || in.awaddr != last_.awaddr || in.awlen != last_.awlen))
    error("AW changed or withdrawn before awready");
  if (hold_w_ && (!in.wvalid || in.wdata != last_.wdata || in.wlast != last_.wlast))
    error("W changed or withdrawn before wready");
  if (hold_ar_ && (!in.arvalid || in.araddr != last_.araddr || in.arlen != last_.arlen))
    error("AR changed or withdrawn before arready");
  if (!in.bready) error("bready low outside reset");
  if (!in.rready) error("rready low outside reset");

  // Write address and data
  const bool aw_fire = in.awvalid && out_.awready;
  const bool w_fire = in.wvalid && out_.wready;
  if (aw_fire) {
    check_address("AW", in.awaddr, in.awlen, in.awsize, in.awburst, in.awcache, in.awprot,
                  in.awid);
    if (w_bursts_taken_ > aw_taken_ || (w_bursts_taken_ == aw_taken_ && !w_open_.empty()))
      ++bursts_w_first;
    else
      ++bursts_aw_first;
    ++aw_taken_;
    aw_.push_back({in.awaddr, in.awlen});
    ++write_bursts;
    ++writes_outstanding_;
    if (writes_outstanding_ > max_writes_outstanding) max_writes_outstanding = writes_outstanding_;
    if (writes_outstanding_ > kWriteOutstandingLimit)
      error(format("%d write bursts outstanding", writes_outstanding_));
  }
  if (w_fire) {
    if (in.wstrb != 0xFF) error(format("wstrb %02x", in.wstrb));
    w_open_.push_back(in.wdata);
    if (in.wlast) {
      w_.push_back(w_open_);
      w_open_.clear();
      ++w_bursts_taken_;
    } else if (w_open_.size() > 16) {
      error("more than 16 W beats without wlast");
      w_open_.clear();
    }
  }
  pair_bursts();
  if ((in.awvalid || in.wvalid) && !aw_fire && !w_fire)
    ++write_wait_cycles_;
  else
    write_wait_cycles_ = 0;

  // Write response
  if (out_.bvalid && in.bready) {
    if (b_.front().resp != kRespOkay) {
      error_responses.push_back(*cycle_);
      write_errors.push_back({*cycle_, b_.front().address, b_.front().resp});
    }
    b_.pop_front();
    --writes_outstanding_;
  }

  // Read address and data
  if (in.arvalid && out_.arready) {
    check_address("AR", in.araddr, in.arlen, in.arsize, in.arburst, in.arcache, in.arprot,
                  in.arid);
    const uint64_t latency = static_cast<uint64_t>(rng_.range(r_latency_min, r_latency_max));
    ar_.push_back({in.araddr, in.arlen, 0, *cycle_ + latency});
    ++read_bursts;
    if (static_cast<int>(ar_.size()) > max_reads_outstanding)
      max_reads_outstanding = static_cast<int>(ar_.size());
    if (static_cast<int>(ar_.size()) > kReadOutstandingLimit)
      error(format("%zu read bursts outstanding", ar_.size()));
  }
  if (out_.rvalid && in.rready) {
    ReadBurst& burst = ar_.front();
    if (out_.rresp != kRespOkay)
      read_errors.push_back({*cycle_, burst.address + 8ull * burst.beat, out_.rresp});
    if (++burst.beat > burst.len) ar_.pop_front();
    out_.rvalid = false;
  }

  hold_aw_ = in.awvalid && !out_.awready;
  hold_w_ = in.wvalid && !out_.wready;
  hold_ar_ = in.arvalid && !out_.arready;
  last_ = in;
}

}  // namespace tb
