// ============================================================================
// tests_delivery_end.cpp
// Verdicts timed against the delivery's last beat
// ============================================================================

#include <algorithm>

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;
constexpr int kVerdictTimeout = RYG_RRS_ST_VERDICT_TIMEOUT;

const Delivery* delivery_number(RrsEnv& env, uint64_t number) {
  for (const auto& delivery : env.bench.decoder.deliveries)
    if (delivery.number == number) return &delivery;
  return nullptr;
}

// IRQ_STATUS bits against what the run must have set, cleared after
void expect_irq_bits(RrsEnv& env, uint32_t bits, uint32_t expected, const std::string& what) {
  const uint32_t seen = env.read(RYG_RRS_IRQ_STATUS) & bits;
  env.expect(seen == expected, format("%s: IRQ_STATUS bits %02X of %02X set, expected %02X",
                                      what.c_str(), seen, bits, expected));
  env.write(RYG_RRS_IRQ_STATUS, RYG_RRS_IRQ_ALL);
}

void expect_fields(RrsEnv& env, const RrsRequest& request, int status, int attempts, bool soft,
                   uint16_t info, const std::string& what) {
  const RrsCompletion* got = env.bench.completion(request.tag);
  if (got == nullptr) {
    env.expect(false, what + ": no completion");
    return;
  }
  env.expect(got->status == status && got->attempts == attempts && got->soft_started == soft &&
                 got->info == info,
             format("%s: completion status %d attempts %d soft %d info 0x%04x, expected status "
                    "%d attempts %d soft %d info 0x%04x",
                    what.c_str(), got->status, got->attempts, got->soft_started ? 1 : 0, got->info,
                    status, attempts, soft ? 1 : 0, info));
}

// ----------------------------------------------------------------------------
// Verdict time across VERDICT_TIMEOUT
// ----------------------------------------------------------------------------
// One request at a time, each with its own verdict time from its llr_last
// cycle: the reported VERDICT_TIMEOUT - 2 first, then every delay from
// VERDICT_TIMEOUT - 8 to VERDICT_TIMEOUT + 3
void verdict_window(RrsEnv& env, bool soft) {
  env.start();
  Setup setup;
  setup.verdict_timeout = static_cast<uint32_t>(env.rng.range(30, 120));
  env.configure(setup);
  const int timeout = static_cast<int>(setup.verdict_timeout);
  std::printf("figure verdict_timeout %d\n", timeout);

  std::vector<int> delays = {timeout - 2};
  for (int delay = timeout - 8; delay <= timeout + 3; ++delay)
    if (delay != timeout - 2) delays.push_back(delay);

  static const int kTypes[] = {kPtSlc, kPtMlcLower, kPtMlcUpper, kPtTlcMiddle};
  int last_matched = -1;
  int first_timed_out = -1;
  for (size_t index = 0; index < delays.size(); ++index) {
    const int delay = delays[index];
    const int die = static_cast<int>(index % 4);
    const int beats = static_cast<int>(env.rng.range(16, 160));
    const int type = kTypes[env.rng.range(0, 3)];
    const RrsRequest request =
        soft ? env.request(die, type, beats, 0, true) : env.request(die, type, beats, 1);
    const uint16_t info = static_cast<uint16_t>(0x5A00 + index);
    const std::string what = format("%s delivery, verdict %d cycles after llr_last, "
                                    "VERDICT_TIMEOUT %d",
                                    soft ? "soft" : "hard", delay, timeout);

    ScriptedVerdict script;
    script.delivery = env.bench.decoder.deliveries_started();
    script.offset = delay;
    script.pass = true;
    script.info = info;
    const size_t placed = env.bench.decoder.script_verdict(script);
    const uint32_t stray_before = env.read(RYG_RRS_CNT_STRAY_VERDICTS);
    env.submit(request);
    env.drain();
    env.bench.decoder.cancel_scripts();

    // The stand-in's own timing, without which the case is not made
    const Delivery* delivery = delivery_number(env, script.delivery);
    const ScriptedVerdict& sent = env.bench.decoder.scripts[placed];
    if (delivery == nullptr || sent.sent != delivery->last_cycle + static_cast<uint64_t>(delay)) {
      env.expect(false, format("%s: verdict not sent at its cycle (llr_last %llu, verdict %llu)",
                               what.c_str(),
                               static_cast<unsigned long long>(delivery ? delivery->last_cycle : 0),
                               static_cast<unsigned long long>(sent.sent)));
      continue;
    }

    const bool matched = delay <= timeout;
    const RrsCompletion* got = env.bench.completion(request.tag);
    if (got != nullptr && got->status == kOk) last_matched = std::max(last_matched, delay);
    if (got != nullptr && got->status == kVerdictTimeout &&
        (first_timed_out < 0 || delay < first_timed_out))
      first_timed_out = delay;
    expect_fields(env, request, matched ? kOk : kVerdictTimeout, soft ? 0 : 1, soft,
                  matched ? info : 0, what);
    const uint32_t stray = env.read(RYG_RRS_CNT_STRAY_VERDICTS) - stray_before;
    env.expect(stray == (matched ? 0u : 1u),
               format("%s: CNT_STRAY_VERDICTS rose by %u, expected %u", what.c_str(), stray,
                      matched ? 0u : 1u));
    expect_irq_bits(env, RYG_RRS_IRQ_STRAY | RYG_RRS_IRQ_VERDICT_TIMEOUT,
                    matched ? 0u : RYG_RRS_IRQ_STRAY | RYG_RRS_IRQ_VERDICT_TIMEOUT, what);
  }
  if (last_matched >= 0) std::printf("figure last_matched_delay %d\n", last_matched);
  if (first_timed_out >= 0) std::printf("figure first_timed_out_delay %d\n", first_timed_out);
}

TestRegistration window_hard("delivery_end_verdict_window",
                             [](RrsEnv& env) { verdict_window(env, false); });
TestRegistration window_soft("delivery_end_verdict_window_soft",
                             [](RrsEnv& env) { verdict_window(env, true); });

// ----------------------------------------------------------------------------
// Verdict one cycle before llr_last
// ----------------------------------------------------------------------------
struct EarlyCase {
  bool soft = false;
  bool early_pass = false;  // the stray verdict before llr_last
  bool own_pass = false;    // the verdict after llr_last
  int attempts = 1;
};

TestRegistration early("delivery_end_early_verdict", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());

  // A failing stray verdict, then a passing verdict of the hard delivery. A
  // passing stray verdict, then a failing one that starts the retry. A
  // failing stray verdict on the soft delivery, then its passing one.
  const EarlyCase cases[] = {
      {false, false, true, 1},
      {false, true, false, 2},
      {true, false, true, 0},
  };
  for (size_t index = 0; index < 3; ++index) {
    const EarlyCase& chosen = cases[index];
    const int beats = static_cast<int>(env.rng.range(60, 200));
    const int die = static_cast<int>(env.rng.range(0, 3));
    const RrsRequest request = chosen.soft ? env.request(die, kPtMlcUpper, beats, 0, true)
                                           : env.request(die, kPtSlc, beats, 2);
    const uint16_t early_info = static_cast<uint16_t>(0xE000 + index);
    const uint16_t own_info = static_cast<uint16_t>(0x0A00 + index);
    const std::string what = format("%s delivery of %d beats, %s verdict before llr_last",
                                    chosen.soft ? "soft" : "hard", beats,
                                    chosen.early_pass ? "passing" : "failing");

    ScriptedVerdict stray;
    stray.delivery = env.bench.decoder.deliveries_started();
    stray.offset = -1;
    stray.beats = beats;
    stray.pass = chosen.early_pass;
    stray.info = early_info;
    ScriptedVerdict own = stray;
    own.offset = 12;
    own.beats = 0;
    own.pass = chosen.own_pass;
    own.info = own_info;
    const size_t stray_index = env.bench.decoder.script_verdict(stray);
    env.bench.decoder.script_verdict(own);
    ScriptedVerdict retry = own;
    retry.delivery = stray.delivery + 1;
    retry.pass = true;
    retry.info = static_cast<uint16_t>(0x0B00 + index);
    if (!chosen.own_pass) env.bench.decoder.script_verdict(retry);

    const uint32_t stray_before = env.read(RYG_RRS_CNT_STRAY_VERDICTS);
    const size_t bursts_before = env.bench.phy.bursts.size();
    env.submit(request);
    env.drain();
    env.bench.decoder.cancel_scripts();

    // The stray verdict came after the data-out's last PHY beat and before
    // llr_last, else the case is not made
    const Delivery* delivery = delivery_number(env, stray.delivery);
    const ScriptedVerdict& sent = env.bench.decoder.scripts[stray_index];

    // The soft delivery follows the seventh data-out of the row
    const int delivering_burst = chosen.soft ? 7 : 1;
    int seen = 0;
    uint64_t phy_last = 0;
    for (size_t burst = bursts_before; burst < env.bench.phy.bursts.size(); ++burst) {
      const PhyBurst& data = env.bench.phy.bursts[burst];
      if (data.status || data.target != die || data.row != request.row || !data.complete)
        continue;
      if (++seen == delivering_burst) phy_last = data.last_cycle;
    }
    const uint64_t llr_last = delivery != nullptr ? delivery->last_cycle : 0;
    if (delivery == nullptr || phy_last == 0 || sent.sent == 0 || sent.sent <= phy_last ||
        sent.sent >= llr_last) {
      env.expect(false, format("%s: verdict at cycle %llu is not between the last PHY beat at "
                               "%llu and llr_last at %llu",
                               what.c_str(), static_cast<unsigned long long>(sent.sent),
                               static_cast<unsigned long long>(phy_last),
                               static_cast<unsigned long long>(llr_last)));
      continue;
    }
    std::printf("figure early_%zu_after_phy_last %llu\n", index,
                static_cast<unsigned long long>(sent.sent - phy_last));
    std::printf("figure early_%zu_before_llr_last %llu\n", index,
                static_cast<unsigned long long>(llr_last - sent.sent));

    // The pass of the first attempt, or of the retry
    expect_fields(env, request, kOk, chosen.attempts, chosen.soft,
                  chosen.own_pass ? own_info : retry.info, what);
    const uint32_t counted = env.read(RYG_RRS_CNT_STRAY_VERDICTS) - stray_before;
    env.expect(counted == 1,
               format("%s: CNT_STRAY_VERDICTS rose by %u, expected 1", what.c_str(), counted));
    expect_irq_bits(env, RYG_RRS_IRQ_STRAY | RYG_RRS_IRQ_VERDICT_TIMEOUT, RYG_RRS_IRQ_STRAY, what);
  }
});

}  // namespace
}  // namespace tb::rrs
