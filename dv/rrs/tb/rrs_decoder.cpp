// ============================================================================
// rrs_decoder.cpp
// Decoder stand-in on the LLR and verdict streams
// ============================================================================

#include "rrs_decoder.h"

#include <algorithm>

namespace tb::rrs {

Decoder::Decoder(uint64_t seed, const uint64_t* cycle, ErrorLog* errors)
    : rng_(mix_seed(seed, 0x6465636F6465ull)), cycle_(cycle), errors_(errors) {}

void Decoder::error(const std::string& message) {
  errors_->add("decoder", format("cycle %llu: %s", static_cast<unsigned long long>(*cycle_),
                                 message.c_str()));
}

void Decoder::inject_verdict(int tag, bool pass, uint16_t info, uint64_t at_cycle) {
  pending_.push_back({at_cycle, tag & 15, pass, info, false, -1});
}

size_t Decoder::script_verdict(const ScriptedVerdict& script) {
  scripts.push_back(script);
  scripts.back().placed = false;
  scripts.back().tag = -1;
  scripts.back().sent = 0;
  return scripts.size() - 1;
}

void Decoder::cancel_scripts() {
  for (auto& script : scripts) script.placed = true;
}

// Scripted verdicts due before or at the open delivery's llr_last
void Decoder::place_early_verdicts(bool last) {
  for (size_t index = 0; index < scripts.size(); ++index) {
    ScriptedVerdict& script = scripts[index];
    if (script.delivery != current_.number || script.offset > 0 || script.placed) continue;
    const int after = script.beats + script.offset - 1;
    if (after < 1 || last) {
      error(format("verdict scripted %d cycles from llr_last of delivery %llu cannot be placed "
                   "after %d beats",
                   script.offset, static_cast<unsigned long long>(script.delivery), beats_taken_));
      script.placed = true;
      continue;
    }
    if (beats_taken_ != after) continue;
    script.placed = true;
    script.tag = current_.tag;
    pending_.push_back({*cycle_ + 1, current_.tag, script.pass, script.info, false,
                        static_cast<int>(index)});
  }
}

// ----------------------------------------------------------------------------
// Outputs of this cycle
// ----------------------------------------------------------------------------
void Decoder::drive(DecoderOut& out) {
  out = DecoderOut();
  out_credit_ = !credit_due_.empty() && credit_due_.front() <= *cycle_;
  out.credit = out_credit_;

  // Oldest due verdict, held until it transfers
  out_verdict_ = -1;
  for (size_t index = 0; index < pending_.size(); ++index)
    if (pending_[index].due <= *cycle_ &&
        (out_verdict_ < 0 || pending_[index].due < pending_[static_cast<size_t>(out_verdict_)].due))
      out_verdict_ = static_cast<int>(index);
  if (out_verdict_ >= 0) {
    const Pending& verdict = pending_[static_cast<size_t>(out_verdict_)];
    out.vrd_valid = true;
    out.vrd_tag = verdict.tag;
    out.vrd_pass = verdict.pass;
    out.vrd_info = verdict.info;
  }
}

// ----------------------------------------------------------------------------
// Clock edge
// ----------------------------------------------------------------------------
void Decoder::drop_everything() {
  if (open_ || occupied_ > 0) ++dropped_at_reset;
  open_ = false;
  occupied_ = 0;
  grants_unused_ = 0;
  credit_due_.clear();
  pending_.erase(std::remove_if(pending_.begin(), pending_.end(),
                                [](const Pending& verdict) { return verdict.holds_slot; }),
                 pending_.end());
}

void Decoder::finish_delivery() {
  open_ = false;
  current_.last_cycle = *cycle_;
  deliveries.push_back(current_);
  Judgement judgement;
  if (judge) judgement = judge(current_);

  // A script of the delivery's own verdict overrides the judgement
  int script = -1;
  for (size_t index = 0; index < scripts.size(); ++index)
    if (scripts[index].delivery == current_.number && scripts[index].offset > 0 &&
        !scripts[index].placed)
      script = static_cast<int>(index);
  if (script >= 0) {
    ScriptedVerdict& chosen = scripts[static_cast<size_t>(script)];
    chosen.placed = true;
    chosen.tag = current_.tag;
    judgement.pass = chosen.pass;
    judgement.info = chosen.info;
    judgement.latency = chosen.offset - 1;
    judgement.withhold = false;
  }

  if (judgement.withhold) return;
  const int latency = judgement.latency >= 0
                          ? judgement.latency
                          : static_cast<int>(rng_.range(latency_min, latency_max));
  pending_.push_back({*cycle_ + 1 + static_cast<uint64_t>(latency), current_.tag, judgement.pass,
                      judgement.info, true, script});
}

void Decoder::step(const DecoderIn& in) {
  // The consumer forgets its slots while the link is down
  if (!in.link_up || in.in_reset) {
    if (in.llr_valid) error("llr_valid high while llr_link_up is low");
    if (in.link_up) error("llr_link_up high in reset");
    drop_everything();
    link_prev_ = false;
    return;
  }
  if (!link_prev_) {
    for (int slot = 0; slot < slots; ++slot)
      credit_due_.push_back(*cycle_ + 1 + static_cast<uint64_t>(slot));
  }
  link_prev_ = true;

  // Credit of this cycle
  if (out_credit_) {
    credit_due_.pop_front();
    ++grants_unused_;
    ++credits_granted;
  }

  // Verdict transfer
  if (out_verdict_ >= 0) {
    if (!in.vrd_ready) error("vrd_ready low outside reset");
    else {
      const Pending verdict = pending_[static_cast<size_t>(out_verdict_)];
      pending_.erase(pending_.begin() + out_verdict_);
      ++verdicts_sent;
      if (verdict.script >= 0) scripts[static_cast<size_t>(verdict.script)].sent = *cycle_;
      if (on_verdict) on_verdict(*cycle_, verdict.tag, verdict.pass, verdict.info);
      if (verdict.holds_slot) {
        --occupied_;
        const uint64_t delay = static_cast<uint64_t>(rng_.range(0, credit_delay_max));
        const uint64_t due = std::max(*cycle_ + 1 + delay,
                                      credit_due_.empty() ? 0 : credit_due_.back() + 1);
        credit_due_.push_back(due);
      }
    }
  }

  // LLR beats
  if (!in.llr_valid) return;
  for (int cell = 0; cell < 64; ++cell)
    if (in.llrs[static_cast<size_t>(cell)] < -15 || in.llrs[static_cast<size_t>(cell)] > 15)
      error(format("LLR %d of cell %d outside -15 to +15", in.llrs[static_cast<size_t>(cell)],
                   cell));
  if (in.llr_aborted && !in.llr_last) error("llr_aborted without llr_last");
  if (!open_) {
    if (grants_unused_ == 0)
      error(format("delivery with tag %d sent without a credit", in.llr_tag));
    else
      --grants_unused_;
    ++occupied_;
    open_ = true;
    current_ = Delivery();
    current_.number = started_++;
    current_.tag = in.llr_tag;
    current_.first_cycle = *cycle_;
    beats_taken_ = 0;
  } else if (in.llr_tag != current_.tag) {
    error(format("tag changed from %d to %d inside a delivery", current_.tag, in.llr_tag));
  }
  if (in.llr_aborted) {
    for (int cell = 0; cell < 64; ++cell)
      if (in.llrs[static_cast<size_t>(cell)] != 0) {
        error("closing beat of a cut delivery holds a nonzero LLR");
        break;
      }
    current_.aborted = true;
  } else {
    current_.beats.push_back(in.llrs);
  }
  ++beats_taken_;
  place_early_verdicts(in.llr_last);
  if (in.llr_last) finish_delivery();
}

}  // namespace tb::rrs
