// ============================================================================
// rrs_decoder.h
// Decoder stand-in on the LLR and verdict streams
// ============================================================================

#ifndef RRS_DECODER_H
#define RRS_DECODER_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "tb_log.h"
#include "tb_rng.h"

namespace tb::rrs {

using LlrCells = std::array<int, 64>;

struct DecoderIn {
  bool in_reset = true;
  bool link_up = false;
  bool llr_valid = false;
  LlrCells llrs{};
  bool llr_last = false;
  bool llr_aborted = false;
  int llr_tag = 0;
  bool vrd_ready = false;
};

struct DecoderOut {
  bool credit = false;
  bool vrd_valid = false;
  int vrd_tag = 0;
  bool vrd_pass = false;
  uint16_t vrd_info = 0;
};

struct Delivery {
  uint64_t number = 0;  // deliveries counted from the first, by their first beat
  int tag = 0;
  std::vector<LlrCells> beats;
  bool aborted = false;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

// What the decoder does with a finished delivery
struct Judgement {
  bool pass = false;
  uint16_t info = 0;
  int latency = -1;       // last beat to verdict, -1 draws one
  bool withhold = false;  // never answer, nor return the slot
};

// A verdict placed by its cycle relative to the llr_last cycle of one
// delivery. A positive offset is the delivery's own verdict, sent that many
// cycles after llr_last in place of the judged one. An offset of 0 or less
// adds a verdict with the delivery's tag that holds no slot. It is placed
// once beats + offset - 1 beats are taken, so it comes -offset cycles before
// llr_last when the beats come back to back.
struct ScriptedVerdict {
  uint64_t delivery = 0;
  int offset = 1;
  int beats = 0;
  bool pass = false;
  uint16_t info = 0;
  bool placed = false;
  int tag = -1;       // tag of the delivery, once placed
  uint64_t sent = 0;  // cycle of the transfer, 0 until then
};

class Decoder {
 public:
  Decoder(uint64_t seed, const uint64_t* cycle, ErrorLog* errors);

  void drive(DecoderOut& out);
  void step(const DecoderIn& in);

  // Options
  int slots = 4;
  int latency_min = 3;
  int latency_max = 24;
  int credit_delay_max = 3;
  std::function<Judgement(const Delivery&)> judge;

  // A verdict outside the slot accounting, for stray and late cases
  void inject_verdict(int tag, bool pass, uint16_t info, uint64_t at_cycle);

  // Returns the script's index in scripts
  size_t script_verdict(const ScriptedVerdict& script);
  // Scripts not placed yet are dropped
  void cancel_scripts();
  std::vector<ScriptedVerdict> scripts;
  uint64_t deliveries_started() const { return started_; }

  // Figures
  std::vector<Delivery> deliveries;
  uint64_t verdicts_sent = 0;
  uint64_t credits_granted = 0;
  uint64_t dropped_at_reset = 0;
  int grants_unused() const { return grants_unused_; }
  int slots_busy() const { return occupied_; }
  int verdicts_owed() const { return static_cast<int>(pending_.size()); }
  bool delivery_open() const { return open_; }
  bool idle() const { return !open_ && pending_.empty() && credit_due_.empty(); }

  // Called when a verdict transfers
  std::function<void(uint64_t, int, bool, uint16_t)> on_verdict;

 private:
  struct Pending {
    uint64_t due = 0;
    int tag = 0;
    bool pass = false;
    uint16_t info = 0;
    bool holds_slot = false;
    int script = -1;
  };

  void error(const std::string& message);
  void finish_delivery();
  void drop_everything();
  void place_early_verdicts(bool last);

  Rng rng_;
  const uint64_t* cycle_;
  ErrorLog* errors_;

  bool link_prev_ = false;
  bool open_ = false;
  Delivery current_;
  uint64_t started_ = 0;
  int beats_taken_ = 0;
  int occupied_ = 0;
  int grants_unused_ = 0;
  std::vector<Pending> pending_;
  std::deque<uint64_t> credit_due_;
  bool out_credit_ = false;
  int out_verdict_ = -1;
};

}  // namespace tb::rrs

#endif
