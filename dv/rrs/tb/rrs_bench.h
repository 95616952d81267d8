// ============================================================================
// rrs_bench.h
// Clocked environment around the Verilated sequencer
// ============================================================================

#ifndef RRS_BENCH_H
#define RRS_BENCH_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "apb_driver.h"
#include "die_model.h"
#include "phy_model.h"
#include "rrs_channel.h"
#include "rrs_decoder.h"
#include "rrs_host.h"
#include "ryg_rrs_model.h"
#include "tb_log.h"

class VerilatedContext;
class Vryg_rrs_top;

namespace tb::rrs {

class ScoreboardPort;

// A request as the bench follows it from the ports alone
struct HostRequest {
  RrsRequest request;
  uint64_t accepted = 0;
  bool valid = false;
  bool waiting_read = false;  // a hard read is due by the verdicts seen
  int verdicts = 0;           // verdicts of deliveries that were not cut
  bool ended = false;         // completion presented
  bool lost = false;          // ended by a reset of the block, never completes
  // Verdicts by delivery, then the error threshold
  std::vector<bool> script;
  int threshold = -1;
};

struct Figures {
  uint64_t largest_gap = 0;
  uint64_t gaps_measured = 0;
  uint64_t verdict_to_retry = 0;
  uint64_t retries_measured = 0;
  std::vector<uint64_t> abort_to_idle;
  uint64_t ready_low = 0;
};

class RrsBench {
 public:
  RrsBench(VerilatedContext* context, uint64_t seed);
  ~RrsBench();

  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit);

  // Reset of the block alone; the dies, PHY and decoder keep their state
  void set_reset(bool asserted) { rst_n_ = !asserted; }
  bool in_reset() const { return in_reset_; }
  bool rst_n() const { return rst_n_; }
  // The coming cycle is still in reset
  bool next_cycle_in_reset() const { return !rst_n_ || cycles_since_release_ < 2; }

  // Register access that keeps the configuration image in step
  uint32_t read(uint32_t address, bool* slverr = nullptr);
  bool write(uint32_t address, uint32_t data, unsigned strobes = 0xF);
  // CMD.ABORT, with the abort figure and the checkers told
  bool abort();

  // Requests
  void submit(const RrsRequest& request, const std::vector<bool>& script = {},
              int threshold = -1);
  HostRequest* find_request(uint8_t tag);
  bool all_done() const;
  const RrsCompletion* completion(uint8_t tag) const;

  uint64_t cycle = 0;
  uint64_t watchdog_cycle = 4000000;
  ErrorLog errors;
  DieArray dies;
  PhyModel phy;
  ApbIn apb_sampled;
  ApbDriver apb;
  RequestDriver requests;
  CompletionSink completions;
  Decoder decoder;
  RrsConfigImage config;
  ChannelChecker channel;
  Figures figures;
  std::vector<HostRequest> tracked;
  int default_threshold = -1;  // errors a delivery may hold and pass, -1 one percent
  bool restoring = false;     // a restore runs, so nothing is issuable
  bool trace = false;         // prints entries, bursts and verdicts

  // Called every cycle after the outputs of the cycle are sampled
  std::vector<std::function<void()>> monitors;

  // Outputs sampled in the latest cycle
  bool irq = false;
  bool phy_flush = false;
  bool phy_cmd_valid = false;
  uint32_t phy_cmd_entry = 0;
  bool req_ready = false;
  bool cmp_valid = false;
  bool llr_valid = false;
  bool llr_link_up = false;

  // End of test: scoreboard drain, figures and their limits
  void finish();
  void print_figures() const;
  // Completion statuses that a test provokes, one bit per status code
  void tolerate(uint32_t status_mask);

 private:
  void check_reset_ports();
  void sample_llr(DecoderIn& in);
  void after_edge();
  void measure(bool llr_beat);
  Judgement judge(const Delivery& delivery);
  bool waiting_on(int die) const;

  VerilatedContext* context_;
  std::unique_ptr<Vryg_rrs_top> top_;
  std::unique_ptr<ScoreboardPort> scoreboard_;
  bool rst_n_ = false;
  bool in_reset_ = true;
  bool was_in_reset_ = true;
  uint64_t cycles_since_release_ = 0;
  bool assertion_seen_ = false;

  size_t entries_seen_ = 0;
  size_t bursts_seen_ = 0;
  size_t beats_seen_ = 0;
  size_t reads_seen_ = 0;
  uint64_t last_flush_ = 0;
  bool flush_seen_ = false;

  // Delivery to request, by delivery tag
  std::map<int, int> delivery_owner_;
  uint64_t gap_run_ = 0;
  bool was_free_ = false;
  bool retry_timing_ = false;
  uint64_t retry_from_ = 0;
  bool abort_window_ = false;
  uint64_t abort_cycle_ = 0;
  uint64_t abort_last_activity_ = 0;
  bool abort_flush_seen_ = false;
  bool abort_accepted_ = false;
  bool abort_busy_ = false;
  std::array<uint64_t, 4> poll_limits_seen_{};
};

}  // namespace tb::rrs

#endif
