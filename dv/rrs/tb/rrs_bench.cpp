// ============================================================================
// rrs_bench.cpp
// Clocked environment around the Verilated sequencer
// ============================================================================

#include "rrs_bench.h"

#include <algorithm>

#include "Vryg_rrs_top.h"
#include "ryg_rrs_regs.h"
#include "verilated.h"

// The build defines RRS_HAVE_SCOREBOARD once the scoreboard's source exists
#ifdef RRS_HAVE_SCOREBOARD
#include "rrs_scoreboard.h"
#endif

namespace tb::rrs {

// The block stays in reset for the two cycles after the one where rst_n rises
constexpr uint64_t kSyncCycles = 2;
constexpr uint64_t kFlushDelay = 8;
constexpr uint64_t kAbortWindow = 64;
constexpr uint64_t kGapLimit = 16;
constexpr uint64_t kAbortLimit = 32;

// ----------------------------------------------------------------------------
// Scoreboard hooks, all in one place
// ----------------------------------------------------------------------------
class ScoreboardPort {
 public:
  explicit ScoreboardPort(ErrorLog* errors)
      : errors_(errors)
#ifdef RRS_HAVE_SCOREBOARD
        ,
        board_(errors)
#endif
  {
  }

#ifdef RRS_HAVE_SCOREBOARD
  void set_config(const RrsConfigImage& config) { board_.set_config(config); }
  void request(uint64_t cycle, const RrsRequest& request) { board_.on_request(cycle, request); }
  void array_read(uint64_t cycle, int die, uint32_t row, const std::array<int, 26>& offsets) {
    board_.on_array_read(cycle, die, row, offsets);
  }
  void data_out(uint64_t cycle, int die, uint32_t row, uint32_t column,
                const std::vector<uint64_t>& raw, bool complete) {
    board_.on_data_out(cycle, die, row, column, raw, complete);
  }
  void llr_beat(uint64_t cycle, int tag, const LlrCells& llrs, bool last, bool aborted) {
    board_.on_llr_beat(cycle, tag, llrs, last, aborted);
  }
  void verdict(uint64_t cycle, int tag, bool pass, uint16_t info) {
    board_.on_verdict(cycle, tag, pass, info);
  }
  void completion(uint64_t cycle, const RrsCompletion& completion) {
    board_.on_completion(cycle, completion);
  }
  void abort(uint64_t cycle) { board_.on_abort(cycle); }
  void abort_flush(uint64_t cycle) { board_.on_abort_flush(cycle); }
  void reset(uint64_t cycle) { board_.on_reset(cycle); }
  void history_read(uint64_t cycle, int group, int value) {
    board_.on_history_read(cycle, group, value);
  }
  void tolerate(uint32_t status_mask) { board_.tolerate_statuses(status_mask); }
  void finish() { board_.finish(); }
  bool idle() const { return board_.idle(); }
#else
  void set_config(const RrsConfigImage&) {}
  void request(uint64_t, const RrsRequest&) {}
  void array_read(uint64_t, int, uint32_t, const std::array<int, 26>&) {}
  void data_out(uint64_t, int, uint32_t, uint32_t, const std::vector<uint64_t>&, bool) {}
  void llr_beat(uint64_t, int, const LlrCells&, bool, bool) {}
  void verdict(uint64_t, int, bool, uint16_t) {}
  void completion(uint64_t, const RrsCompletion&) {}
  void abort(uint64_t) {}
  void abort_flush(uint64_t) {}
  void reset(uint64_t) {}
  void history_read(uint64_t, int, int) {}
  void tolerate(uint32_t) {}
  void finish() { errors_->add("scoreboard", "the reference scoreboard is not built in"); }
  bool idle() const { return true; }
#endif

 private:
  ErrorLog* errors_;
#ifdef RRS_HAVE_SCOREBOARD
  RrsScoreboard board_;
#endif
};

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
RrsBench::RrsBench(VerilatedContext* context, uint64_t seed)
    : dies(seed, &cycle, &errors),
      phy(seed, &dies, &cycle, &errors),
      apb([this]() { tick(); }, &apb_sampled),
      requests(seed),
      completions(seed, &cycle, &errors),
      decoder(seed, &cycle, &errors),
      channel(&cycle, &errors, &config),
      context_(context),
      top_(new Vryg_rrs_top(context, "top")),
      scoreboard_(new ScoreboardPort(&errors)) {
  context_->fatalOnError(false);
  decoder.judge = [this](const Delivery& delivery) { return judge(delivery); };
  decoder.on_verdict = [this](uint64_t at, int tag, bool pass, uint16_t info) {
    if (trace)
      std::printf("trace %llu verdict tag %d %s\n", static_cast<unsigned long long>(at), tag,
                  pass ? "pass" : "fail");
    scoreboard_->verdict(at, tag, pass, info);
    auto owner = delivery_owner_.find(tag);
    if (owner == delivery_owner_.end()) return;
    HostRequest& host = tracked[static_cast<size_t>(owner->second)];
    delivery_owner_.erase(owner);
    if (host.ended || pass || host.verdicts >= host.request.hard_limit) return;
    host.waiting_read = true;
    const int die = host.request.die;
    if (!phy.busy() && !phy_cmd_valid && channel.known(die) &&
        channel.episode(die) == ChannelChecker::Episode::kNone && !retry_timing_) {
      retry_timing_ = true;
      retry_from_ = at;
    }
  };
  scoreboard_->set_config(config);

  // One clock edge with rst_n low before the first checked cycle, with
  // assertions off because the checkers would sample state no reset reached
  context_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  context_->assertOn(true);
  context_->gotError(false);
  context_->gotFinish(false);
}

RrsBench::~RrsBench() { top_->final(); }

// ----------------------------------------------------------------------------
// Register access
// ----------------------------------------------------------------------------
uint32_t RrsBench::read(uint32_t address, bool* slverr) {
  bool error = false;
  const uint32_t value = apb.read(address, &error);
  if (slverr) *slverr = error;
  if (!error && address >= RYG_RRS_HISTORY(0) && address < RYG_RRS_HISTORY(RYG_RRS_GROUPS))
    scoreboard_->history_read(cycle - 1, static_cast<int>((address - RYG_RRS_HISTORY(0)) / 4),
                              static_cast<int>(value & 0x1F));
  return value;
}

bool RrsBench::write(uint32_t address, uint32_t data, unsigned strobes) {
  const bool error = apb.write(address, data, strobes);
  if (!error && strobes == 0xF && config.apply_write(address, data))
    scoreboard_->set_config(config);
  return error;
}

bool RrsBench::abort() {
  // Only an operation seen on the channel proves the block busy, so only then
  // must the abort flush
  bool busy = phy.busy() || channel.template_open();
  for (int die = 0; die < 4; ++die)
    busy = busy || channel.episode(die) != ChannelChecker::Episode::kNone;
  const bool paused = requests.paused;
  requests.paused = true;
  const bool error = write(RYG_RRS_CMD, RYG_RRS_CMD_ABORT);
  if (error) {
    errors.add("apb", "CMD.ABORT refused");
    requests.paused = paused;
    return false;
  }
  abort_cycle_ = cycle - 1;
  if (trace) std::printf("trace %llu abort\n", static_cast<unsigned long long>(abort_cycle_));
  abort_last_activity_ = abort_cycle_;
  abort_window_ = true;
  abort_accepted_ = false;
  abort_flush_seen_ = false;
  abort_busy_ = busy;
  scoreboard_->abort(abort_cycle_);
  for (auto& host : tracked) host.waiting_read = false;
  delivery_owner_.clear();
  retry_timing_ = false;
  run(kAbortWindow);
  requests.paused = paused;
  return true;
}

// ----------------------------------------------------------------------------
// Requests
// ----------------------------------------------------------------------------
void RrsBench::submit(const RrsRequest& request, const std::vector<bool>& script, int threshold) {
  const PageType& type = config.page_type[static_cast<size_t>(request.page_type & 15)];
  PageSpec spec;
  spec.mode = type.mode;
  spec.level_mask = type.level_mask;
  dies[request.die].set_row_page(request.row, spec);
  HostRequest host;
  host.request = request;
  host.script = script;
  host.threshold = threshold;
  tracked.push_back(host);
  requests.queue.push_back(request);
}

HostRequest* RrsBench::find_request(uint8_t tag) {
  for (auto& host : tracked)
    if (host.request.tag == tag && host.accepted != 0 && !host.ended) return &host;
  return nullptr;
}

bool RrsBench::all_done() const {
  if (!requests.queue.empty() || requests.presenting()) return false;
  for (const auto& host : tracked)
    if (!host.ended) return false;
  for (const auto& host : tracked)
    if (!host.lost && completion(host.request.tag) == nullptr) return false;
  return !cmp_valid;
}

const RrsCompletion* RrsBench::completion(uint8_t tag) const {
  for (auto record = completions.taken.rbegin(); record != completions.taken.rend(); ++record)
    if (record->completion.tag == tag) return &record->completion;
  return nullptr;
}

bool RrsBench::waiting_on(int die) const {
  for (const auto& host : tracked)
    if (!host.ended && host.valid && host.waiting_read && host.request.die == die) return true;
  return false;
}

// ----------------------------------------------------------------------------
// Decoder verdicts: the delivery is matched to the data-out whose raw bits it
// follows, and judged against the page as written
// ----------------------------------------------------------------------------
Judgement RrsBench::judge(const Delivery& delivery) {
  Judgement judgement;
  if (delivery.aborted || delivery.beats.empty()) return judgement;
  const size_t beats = delivery.beats.size();

  int best = -1;
  uint64_t best_score = ~0ull;
  const int first = std::max(0, static_cast<int>(phy.bursts.size()) - 48);
  for (int index = static_cast<int>(phy.bursts.size()) - 1; index >= first; --index) {
    const PhyBurst& burst = phy.bursts[static_cast<size_t>(index)];
    if (burst.status || burst.beats.size() != beats) continue;
    // An LLR table of negative values turns every sign, so the burst that
    // agrees or disagrees most is taken
    uint64_t agree = 0;
    uint64_t disagree = 0;
    for (size_t beat = 0; beat < beats; ++beat)
      for (int cell = 0; cell < 64; ++cell) {
        const int llr = delivery.beats[beat][static_cast<size_t>(cell)];
        const int bit = static_cast<int>((burst.beats[beat] >> cell) & 1);
        disagree += (llr > 0 && bit) || (llr < 0 && !bit);
        agree += (llr > 0 && !bit) || (llr < 0 && bit);
      }
    const uint64_t score = std::min(agree, disagree);
    if (score < best_score) {
      best_score = score;
      best = index;
    }
  }
  if (best < 0) return judgement;
  const PhyBurst& source = phy.bursts[static_cast<size_t>(best)];

  int owner = -1;
  for (size_t index = 0; index < tracked.size() && owner < 0; ++index) {
    const HostRequest& host = tracked[index];
    if (!host.ended && host.accepted != 0 && host.request.die == source.target &&
        host.request.row == source.row && host.request.column == source.column)
      owner = static_cast<int>(index);
  }
  if (owner < 0) return judgement;
  HostRequest& host = tracked[static_cast<size_t>(owner)];

  // Hard-decision errors against the written page, an LLR of 0 counting
  const std::vector<uint64_t> written =
      dies[source.target].written_page(source.row, static_cast<int>(source.column / 8),
                                       static_cast<int>(beats));
  int wrong = 0;
  for (size_t beat = 0; beat < beats; ++beat)
    for (int cell = 0; cell < 64; ++cell) {
      const int llr = delivery.beats[beat][static_cast<size_t>(cell)];
      const int bit = static_cast<int>((written[beat] >> cell) & 1);
      wrong += llr == 0 || (llr > 0) == (bit == 1);
    }

  const size_t index = static_cast<size_t>(host.verdicts);
  ++host.verdicts;
  if (index < host.script.size()) judgement.pass = host.script[index];
  else {
    int limit = static_cast<int>(beats) * 64 / 100;
    if (default_threshold >= 0) limit = default_threshold;
    if (host.threshold >= 0) limit = host.threshold;
    judgement.pass = wrong <= limit;
  }
  judgement.info = static_cast<uint16_t>(std::min(wrong, 0xFFFF));
  delivery_owner_[delivery.tag] = owner;
  return judgement;
}

// ----------------------------------------------------------------------------
// Clock
// ----------------------------------------------------------------------------
void RrsBench::check_reset_ports() {
  const Vryg_rrs_top& t = *top_;
  const unsigned long long now = static_cast<unsigned long long>(cycle);
  if (in_reset_) {
    const struct {
      const char* name;
      bool high;
    } ports[] = {{"apb_pready", t.apb_pready != 0},   {"phy_cmd_valid", t.phy_cmd_valid != 0},
                 {"phy_data_ready", t.phy_data_ready != 0}, {"req_ready", t.req_ready != 0},
                 {"cmp_valid", t.cmp_valid != 0},     {"llr_valid", t.llr_valid != 0},
                 {"llr_link_up", t.llr_link_up != 0}, {"vrd_ready", t.vrd_ready != 0},
                 {"irq", t.irq != 0}};
    for (const auto& port : ports)
      if (port.high) errors.add("reset", format("cycle %llu: %s high in reset", now, port.name));
    if (!t.phy_flush) errors.add("reset", format("cycle %llu: phy_flush low in reset", now));
    return;
  }
  if (!t.phy_data_ready) {
    ++figures.ready_low;
    errors.add("phy", format("cycle %llu: phy_data_ready low outside reset", now));
  }
  if (!t.vrd_ready) errors.add("verdict", format("cycle %llu: vrd_ready low outside reset", now));
  if (!t.llr_link_up) errors.add("llr", format("cycle %llu: llr_link_up low outside reset", now));
}

void RrsBench::sample_llr(DecoderIn& in) {
  const Vryg_rrs_top& t = *top_;
  in.llr_valid = t.llr_valid;
  in.llr_last = t.llr_last;
  in.llr_aborted = t.llr_aborted;
  in.llr_tag = t.llr_tag;
  for (int cell = 0; cell < 64; ++cell) {
    const unsigned lsb = RYG_RRS_LLR_CELL_LSB(cell);
    const unsigned word = lsb / 32;
    const unsigned shift = lsb % 32;
    uint64_t bits = t.llr_data[word] >> shift;
    if (shift > 27) bits |= static_cast<uint64_t>(t.llr_data[word + 1]) << (32 - shift);
    const int value = static_cast<int>(bits & 0x1F);
    in.llrs[static_cast<size_t>(cell)] = value >= 16 ? value - 32 : value;
  }
}

void RrsBench::tick() {
  if (cycle >= watchdog_cycle)
    throw TestAbort(
        format("watchdog expired at cycle %llu", static_cast<unsigned long long>(cycle)));

  // Reset state of this cycle
  const bool rst_n_driven = rst_n_;
  if (!rst_n_driven) cycles_since_release_ = 0;
  in_reset_ = !rst_n_driven || cycles_since_release_ < kSyncCycles;
  if (in_reset_ && !was_in_reset_) {
    channel.on_reset();
    scoreboard_->reset(cycle);
    for (auto& host : tracked)
      if (host.accepted != 0 && completion(host.request.tag) == nullptr) {
        host.ended = true;
        host.lost = true;
        host.waiting_read = false;
      }
    delivery_owner_.clear();
    retry_timing_ = false;
    abort_window_ = false;
    config = RrsConfigImage();
    scoreboard_->set_config(config);
  }
  was_in_reset_ = in_reset_;

  // Inputs of this cycle
  PhyOut phy_out;
  phy.drive(phy_out);
  DecoderOut decoder_out;
  decoder.drive(decoder_out);
  bool req_valid = false;
  DescWords words{};
  requests.drive(req_valid, words);
  const bool cmp_ready = completions.drive();

  Vryg_rrs_top& t = *top_;
  t.rst_n = rst_n_driven;
  t.apb_psel = apb.out.psel;
  t.apb_penable = apb.out.penable;
  t.apb_pwrite = apb.out.pwrite;
  t.apb_paddr = static_cast<uint16_t>(apb.out.paddr);
  t.apb_pwdata = apb.out.pwdata;
  t.apb_pstrb = apb.out.pstrb;
  t.apb_pprot = apb.out.pprot;
  t.phy_cmd_ready = phy_out.cmd_ready;
  t.phy_data_valid = phy_out.data_valid;
  t.phy_data = phy_out.data;
  t.phy_data_last = phy_out.data_last;
  t.req_valid = req_valid;
  for (size_t word = 0; word < words.size(); ++word) t.req_desc[word] = words[word];
  t.cmp_ready = cmp_ready;
  t.llr_credit = decoder_out.credit;
  t.vrd_valid = decoder_out.vrd_valid;
  t.vrd_tag = static_cast<uint8_t>(decoder_out.vrd_tag);
  t.vrd_pass = decoder_out.vrd_pass;
  t.vrd_info = decoder_out.vrd_info;
  t.clk = 0;
  context_->time(10 * cycle);
  t.eval();

  // Outputs of this cycle
  apb_sampled.prdata = t.apb_prdata;
  apb_sampled.pready = t.apb_pready;
  apb_sampled.pslverr = t.apb_pslverr;
  irq = t.irq;
  phy_flush = t.phy_flush;
  phy_cmd_valid = t.phy_cmd_valid;
  phy_cmd_entry = t.phy_cmd_entry;
  req_ready = t.req_ready;
  cmp_valid = t.cmp_valid;
  llr_valid = t.llr_valid;
  llr_link_up = t.llr_link_up;
  const uint64_t cmp_entry = t.cmp_entry;
  check_reset_ports();

  PhyIn phy_in;
  phy_in.cmd_valid = t.phy_cmd_valid;
  phy_in.cmd_entry = t.phy_cmd_entry;
  phy_in.flush = t.phy_flush;
  phy_in.data_ready = t.phy_data_ready;

  DecoderIn decoder_in;
  decoder_in.in_reset = in_reset_;
  decoder_in.link_up = t.llr_link_up;
  decoder_in.vrd_ready = t.vrd_ready;
  sample_llr(decoder_in);

  // Monitors of this cycle
  if (!in_reset_) {
    if (phy_flush) {
      if (trace) std::printf("trace %llu flush\n", static_cast<unsigned long long>(cycle));
      if (abort_window_ && !abort_flush_seen_) {
        abort_flush_seen_ = true;
        channel.on_abort(abort_cycle_);
        scoreboard_->abort_flush(cycle);
      }
      channel.on_flush(phy);
      last_flush_ = cycle;
      flush_seen_ = true;
    }
    // After the flush, which takes the entry presented up to this cycle
    channel.on_presented(phy_cmd_valid, phy_cmd_entry);
    if (abort_window_ && !abort_flush_seen_ && abort_busy_ && cycle > abort_cycle_ + kFlushDelay) {
      abort_flush_seen_ = true;
      errors.add("abort", format("cycle %llu: no flush within %llu cycles of CMD.ABORT",
                                 static_cast<unsigned long long>(cycle),
                                 static_cast<unsigned long long>(kFlushDelay)));
    }
    channel.check_flush_due();
    if (decoder_in.llr_valid)
      scoreboard_->llr_beat(cycle, decoder_in.llr_tag, decoder_in.llrs, decoder_in.llr_last,
                            decoder_in.llr_aborted);
    if (cmp_valid) {
      const RrsCompletion shown = unpack_completion(cmp_entry);
      if (HostRequest* host = find_request(shown.tag)) {
        host->ended = true;
        host->waiting_read = false;
      }
    }
    measure(decoder_in.llr_valid);
  }
  for (auto& monitor : monitors) monitor();

  // Clock edge
  phy.step(phy_in, in_reset_);
  decoder.step(decoder_in);
  RrsRequest taken;
  if (requests.step(t.req_ready, in_reset_, taken)) {
    if (abort_window_) abort_accepted_ = true;
    for (auto& host : tracked)
      if (host.accepted == 0 && host.request.tag == taken.tag && host.request.row == taken.row) {
        host.accepted = cycle;
        host.valid = descriptor_valid(config, taken);
        // A request of no hard attempt starts with its soft attempt, which may wait
        // for a buffer, so it is not counted as issuable
        host.waiting_read = host.valid && taken.hard_limit > 0;
        break;
      }
    scoreboard_->request(cycle, taken);
  }
  RrsCompletion got;
  if (completions.step(cmp_valid, cmp_entry, in_reset_, got)) scoreboard_->completion(cycle, got);
  t.clk = 1;
  context_->time(10 * cycle + 5);
  t.eval();
  dies.tick();
  after_edge();
  ++cycle;
  if (rst_n_driven) ++cycles_since_release_;

  if (context_->gotError() && !assertion_seen_) {
    assertion_seen_ = true;
    errors.add("assertion", format("cycle %llu: a bound checker reported an error",
                                   static_cast<unsigned long long>(cycle)));
  }
}

// Entries, array reads and bursts of the edge just taken
void RrsBench::after_edge() {
  for (; entries_seen_ < phy.entries.size(); ++entries_seen_) {
    const PhyEntry& entry = phy.entries[entries_seen_];
    if (trace)
      std::printf("trace %llu entry kind %d die %d arg %03X\n",
                  static_cast<unsigned long long>(entry.cycle), entry.kind, entry.target,
                  entry.arg);
    channel.on_entry(entry);
  }
  for (; reads_seen_ < dies.reads.size(); ++reads_seen_) {
    const ReadEvent& read = dies.reads[reads_seen_];
    scoreboard_->array_read(cycle, read.target, read.row, read.offsets);
    for (auto& host : tracked)
      if (!host.ended && host.request.die == read.target && host.request.row == read.row) {
        host.waiting_read = false;
        break;
      }
  }

  // Bursts: beats so far, then every burst that has ended
  if (!phy.bursts.empty()) {
    const size_t beats = phy.bursts.back().beats.size();
    if (bursts_seen_ == phy.bursts.size() - 1 && beats != beats_seen_) channel.on_beat();
    beats_seen_ = beats;
  }
  while (bursts_seen_ < phy.bursts.size()) {
    const bool latest = bursts_seen_ + 1 == phy.bursts.size();
    if (latest && phy.in_dout()) break;
    const PhyBurst& burst = phy.bursts[bursts_seen_];
    if (trace)
      std::printf("trace %llu burst die %d %s beats %zu%s%s status %02llX\n",
                  static_cast<unsigned long long>(cycle), burst.target,
                  burst.status ? "status" : "data", burst.beats.size(),
                  burst.complete ? " complete" : "", burst.flushed ? " flushed" : "",
                  static_cast<unsigned long long>(burst.beats.empty() ? 0 : burst.beats[0] & 0xFF));
    channel.on_burst_end(burst);
    if (!burst.status)
      scoreboard_->data_out(cycle, burst.target, burst.row, burst.column, burst.beats,
                            burst.complete);
    if (channel.poll_limits_reached[static_cast<size_t>(burst.target & 3)] !=
        poll_limits_seen_[static_cast<size_t>(burst.target & 3)]) {
      // Requests waiting on a die that reached POLL_LIMIT end with DIE_TIMEOUT
      poll_limits_seen_[static_cast<size_t>(burst.target & 3)] =
          channel.poll_limits_reached[static_cast<size_t>(burst.target & 3)];
      for (auto& host : tracked)
        if (host.request.die == burst.target) host.waiting_read = false;
    }
    ++bursts_seen_;
    beats_seen_ = bursts_seen_ < phy.bursts.size() ? phy.bursts[bursts_seen_].beats.size() : 0;
  }
}

// ----------------------------------------------------------------------------
// Targets
// ----------------------------------------------------------------------------
void RrsBench::measure(bool llr_beat) {
  // Abort to idle
  if (abort_window_) {
    // A request accepted after the abort starts new work, so the block was idle
    if ((phy_cmd_valid || llr_beat || phy.in_dout()) && !abort_accepted_)
      abort_last_activity_ = cycle;
    if (cycle >= abort_cycle_ + kAbortWindow) {
      abort_window_ = false;
      const uint64_t took = abort_last_activity_ - abort_cycle_;
      figures.abort_to_idle.push_back(took);
      if (took > kAbortLimit)
        errors.add("figure", format("abort at cycle %llu reached idle after %llu cycles",
                                    static_cast<unsigned long long>(abort_cycle_),
                                    static_cast<unsigned long long>(took)));
    }
  }

  // Failing verdict to the retry's first entry
  if (retry_timing_ && phy_cmd_valid) {
    retry_timing_ = false;
    const uint64_t took = cycle - retry_from_;
    ++figures.retries_measured;
    figures.verdict_to_retry = std::max(figures.verdict_to_retry, took);
    if (took > kGapLimit)
      errors.add("figure", format("cycle %llu: %llu cycles from a failing verdict to the retry",
                                  static_cast<unsigned long long>(cycle),
                                  static_cast<unsigned long long>(took)));
  }

  // Idle channel while a template is issuable
  const bool channel_free = !phy.busy() && !phy_cmd_valid && !phy_flush &&
                            (!flush_seen_ || cycle > last_flush_ + kFlushDelay) &&
                            !abort_window_ && !restoring;
  bool issuable = false;
  const char* why = "";
  int why_die = 0;
  for (int die = 0; die < 4 && channel_free && !issuable; ++die) {
    const bool waiting = waiting_on(die);
    why_die = die;
    if (channel.poll_due(die, waiting)) {
      issuable = true;
      why = "poll";
    } else if (channel.data_out_due(die) &&
               decoder.grants_unused() >= 2 + channel.data_outs_open()) {
      issuable = true;
      why = "data-out";
    } else if (waiting && channel.known(die) &&
               channel.episode(die) == ChannelChecker::Episode::kNone) {
      issuable = true;
      why = "read";
    }
  }
  // A run starts only where the channel has just become free, so work that
  // turns issuable on a channel idle before it is not timed
  const bool starts = channel_free && issuable && gap_run_ == 0 && !was_free_;
  was_free_ = channel_free;
  if (trace && starts)
    std::printf("trace %llu %s of die %d issuable as the channel frees\n",
                static_cast<unsigned long long>(cycle), why, why_die);
  if (starts || (channel_free && issuable && gap_run_ > 0)) {
    ++gap_run_;
    if (gap_run_ == 1) ++figures.gaps_measured;
    if (gap_run_ == kGapLimit + 1)
      errors.add("figure", format("cycle %llu: channel idle for %llu cycles with a template "
                                  "issuable",
                                  static_cast<unsigned long long>(cycle),
                                  static_cast<unsigned long long>(gap_run_)));
    figures.largest_gap = std::max(figures.largest_gap, gap_run_);
  } else {
    gap_run_ = 0;
  }
}

void RrsBench::run(uint64_t cycles) {
  for (uint64_t index = 0; index < cycles; ++index) tick();
}

bool RrsBench::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t index = 0; index < limit; ++index) {
    tick();
    if (done()) return true;
  }
  return false;
}

void RrsBench::finish() { scoreboard_->finish(); }

void RrsBench::tolerate(uint32_t status_mask) { scoreboard_->tolerate(status_mask); }

void RrsBench::print_figures() const {
  std::printf("figure channel_gap %llu\n",
              static_cast<unsigned long long>(figures.largest_gap));
  std::printf("figure gaps_measured %llu\n",
              static_cast<unsigned long long>(figures.gaps_measured));
  std::printf("figure verdict_to_retry %llu\n",
              static_cast<unsigned long long>(figures.verdict_to_retry));
  std::printf("figure retries_measured %llu\n",
              static_cast<unsigned long long>(figures.retries_measured));
  for (size_t index = 0; index < figures.abort_to_idle.size(); ++index)
    std::printf("figure abort_%zu %llu\n", index,
                static_cast<unsigned long long>(figures.abort_to_idle[index]));
  std::printf("figure stall_cycles %llu\n", static_cast<unsigned long long>(phy.stall_cycles));
  std::printf("figure ready_low %llu\n", static_cast<unsigned long long>(figures.ready_low));
  std::printf("figure deliveries %zu\n", decoder.deliveries.size());
  std::printf("figure array_reads %llu\n", static_cast<unsigned long long>(channel.array_reads));
  std::printf("figure polls %llu\n", static_cast<unsigned long long>(channel.polls));
}

}  // namespace tb::rrs
