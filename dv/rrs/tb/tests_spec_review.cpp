// ============================================================================
// tests_spec_review.cpp
// Cut operations, shared templates and same-cycle commands
// ============================================================================

#include <memory>

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;

uint32_t status_bit(int status) { return 1u << status; }

HostRequest* host_of(RrsEnv& env, const RrsRequest& request) {
  for (auto& host : env.bench.tracked)
    if (host.request.tag == request.tag && host.request.row == request.row) return &host;
  return nullptr;
}

bool accepted(RrsEnv& env, const RrsRequest& request) {
  const HostRequest* host = host_of(env, request);
  return host != nullptr && host->accepted != 0;
}

// Runs until the PHY takes a command byte of one die
void until_command(RrsEnv& env, int die, uint8_t byte, const std::string& what) {
  const size_t from = env.bench.phy.entries.size();
  env.run_until(
      [&]() {
        for (size_t index = from; index < env.bench.phy.entries.size(); ++index) {
          const PhyEntry& entry = env.bench.phy.entries[index];
          if (entry.kind == static_cast<int>(RYG_RRS_PHY_CMD) && entry.target == die &&
              static_cast<uint8_t>(entry.arg) == byte)
            return true;
        }
        return false;
      },
      200000, what);
}

// Data bursts of a die, in order
std::vector<const PhyBurst*> data_bursts(RrsEnv& env, int die) {
  std::vector<const PhyBurst*> found;
  for (const auto& burst : env.bench.phy.bursts)
    if (burst.target == die && !burst.status) found.push_back(&burst);
  return found;
}

std::vector<const ReadEvent*> reads_of(RrsEnv& env, int die, uint32_t row) {
  std::vector<const ReadEvent*> found;
  for (const auto& read : env.bench.dies.reads)
    if (read.target == die && read.row == row) found.push_back(&read);
  return found;
}

// Credit count checked between steps, never above the slots
void check_credits(RrsEnv& env, const char* where) {
  const uint32_t credits = RYG_RRS_STATUS_CREDITS(env.status());
  env.expect(credits <= static_cast<uint32_t>(env.setup.slots),
             format("%s: STATUS.CREDITS %u with %d slots", where, credits, env.setup.slots));
}

void drain_counting_credits(RrsEnv& env, uint64_t limit = 400000) {
  const uint64_t until = env.bench.cycle + limit;
  while (!(env.bench.all_done() && env.bench.decoder.idle())) {
    if (env.bench.cycle >= until) {
      env.expect(false, "requests did not drain");
      break;
    }
    check_credits(env, "while draining");
    env.bench.run(6);
  }
  env.bench.run(32);
}

// Once the consumer holds nothing, every slot is back in the count and no
// tag waits for a verdict
void expect_all_returned(RrsEnv& env) {
  env.bench.run(16);
  const uint32_t status = env.status();
  env.expect(RYG_RRS_STATUS_CREDITS(status) == static_cast<uint32_t>(env.setup.slots),
             format("STATUS.CREDITS %u after every slot came back, %d slots",
                    RYG_RRS_STATUS_CREDITS(status), env.setup.slots));
  const uint32_t tags = RYG_RRS_TAGS_RESERVED(env.read(RYG_RRS_TAGS));
  env.expect(tags == 0, format("TAGS %04X with no verdict owed", tags));
}

void expect_irq(RrsEnv& env, uint32_t bit, const char* name) {
  const uint32_t value = env.read(RYG_RRS_IRQ_STATUS);
  env.expect((value & bit) != 0, format("IRQ_STATUS.%s clear, IRQ_STATUS %08X", name, value));
  env.write(RYG_RRS_IRQ_STATUS, bit);
}

// Deliveries that ended with a closing beat
int cut_deliveries(RrsEnv& env) {
  int count = 0;
  for (const auto& delivery : env.bench.decoder.deliveries) count += delivery.aborted ? 1 : 0;
  return count;
}

// Data-out of a mode cut down to what the die takes. The die leaves its status
// output only at E0h after 06h and five address cycles, so the template is
// 06h-address-E0h-DOUT, with no WAIT.
void program_short_data_out(RrsEnv& env, int mode) {
  const VendorProfile& profile = env.profile;
  const int start = env.tables.templates_used;
  int next = start;
  auto place = [&](unsigned kind, unsigned arg) {
    env.write(RYG_RRS_TEMPLATE(next), RYG_RRS_TPL(kind, arg));
    ++next;
  };
  place(RYG_RRS_TPL_CMD, profile.column_cmd);
  place(RYG_RRS_TPL_ADDR_COL, 0);
  place(RYG_RRS_TPL_ADDR_COL, 1);
  for (unsigned byte = 0; byte < 3; ++byte) place(RYG_RRS_TPL_ADDR_ROW, byte);
  place(RYG_RRS_TPL_CMD, profile.column_confirm);
  place(RYG_RRS_TPL_DOUT, 0);
  place(RYG_RRS_TPL_END, 0);
  const uint32_t word = env.tables.mode_word[static_cast<size_t>(mode)];
  env.write(RYG_RRS_MODE(mode), (word & ~0x7F00u) | RYG_RRS_MODE_DOUT_START(start));
}

// Cycles from a status DOUT to its beat while the failing poll is placed
constexpr int kLateStatus = 64;

// Places the poll of die 1 that shows ready and fail between the ready poll of
// die 0 that makes A's data-out due and that data-out. Die 1 is held busy
// after its read. Once armed, the next status DOUT of die 0 lets die 1 go, and
// the status beats of that poll and of the next one come kLateStatus cycles
// after their DOUT, so die 1's poll is taken while die 0's beat waits, and A's
// data-out while die 1's beat waits. Data bursts keep one cycle of latency.
struct FailPoll {
  bool armed = false;
  bool open = false;
  bool closed = false;
  size_t flushes = 0;
};

std::shared_ptr<FailPoll> place_fail_poll(RrsEnv& env) {
  auto placed = std::make_shared<FailPoll>();
  env.bench.monitors.push_back([&env, placed]() {
    RrsBench& bench = env.bench;
    const uint32_t entry = bench.phy_cmd_entry;
    const bool status_dout = bench.phy_cmd_valid &&
                             RYG_RRS_PHY_ENTRY_KIND(entry) == RYG_RRS_PHY_DOUT &&
                             RYG_RRS_PHY_ENTRY_ARG(entry) == 1;
    if (placed->armed && !placed->open && status_dout && RYG_RRS_PHY_ENTRY_TARGET(entry) == 0) {
      placed->open = true;
      placed->flushes = bench.phy.flush_cycles.size();
      bench.dies[1].set_rb_stuck(false);
    }
    if (!placed->open || placed->closed) return;
    if (bench.phy.flush_cycles.size() > placed->flushes) {
      placed->closed = true;
      bench.phy.dout_latency = 1;
      return;
    }
    bench.phy.dout_latency = status_dout ? kLateStatus : 1;
  });
  return placed;
}

// Die 1's status beat that showed ready and fail, the flush after it, and
// A's data-out entries on die 0 around them
struct FailTiming {
  uint64_t fail_beat = 0;
  uint64_t flush = 0;
  uint64_t first_entry = 0;  // first entry of die 0 after the status beat
  int entries_before_flush = 0;
  uint64_t dout = 0;         // data DOUT of die 0 between the two, 0 when none
};

FailTiming fail_timing(RrsEnv& env) {
  FailTiming timing;
  const uint8_t ready = env.profile.status_ready;
  const uint8_t fail = env.profile.status_fail;
  for (const auto& burst : env.bench.phy.bursts) {
    if (burst.target != 1 || !burst.status || burst.beats.empty()) continue;
    const uint8_t status = static_cast<uint8_t>(burst.beats[0]);
    if ((status & ready) == ready && (status & fail) != 0) {
      timing.fail_beat = burst.last_cycle;
      break;
    }
  }
  if (timing.fail_beat == 0) return timing;
  for (uint64_t flush : env.bench.phy.flush_cycles)
    if (flush >= timing.fail_beat) {
      timing.flush = flush;
      break;
    }
  for (const auto& entry : env.bench.phy.entries) {
    if (entry.target != 0 || entry.cycle <= timing.fail_beat) continue;
    if (timing.flush != 0 && entry.cycle >= timing.flush) break;
    if (timing.first_entry == 0) timing.first_entry = entry.cycle;
    ++timing.entries_before_flush;
    if (entry.kind == static_cast<int>(RYG_RRS_PHY_DOUT) && entry.arg != 1)
      timing.dout = entry.cycle;
  }
  return timing;
}

std::string describe(const FailTiming& timing) {
  const std::string dout =
      timing.dout != 0
          ? format("its data DOUT at %llu", static_cast<unsigned long long>(timing.dout))
          : std::string("no data DOUT of die 0 before the flush");
  return format("status beat of die 1 at cycle %llu, flush at %llu, %d entries of die 0 from "
                "cycle %llu before the flush, %s",
                static_cast<unsigned long long>(timing.fail_beat),
                static_cast<unsigned long long>(timing.flush), timing.entries_before_flush,
                static_cast<unsigned long long>(timing.first_entry), dout.c_str());
}

// Verdicts as the decoder stand-in sends them, by cycle and tag
struct VerdictLog : std::vector<std::pair<uint64_t, int>> {
  std::function<void(uint64_t, int, bool, uint16_t)> chained;
  void restore(RrsEnv& env) { env.bench.decoder.on_verdict = chained; }
};

std::shared_ptr<VerdictLog> record_verdicts(RrsEnv& env) {
  auto log = std::make_shared<VerdictLog>();
  log->chained = env.bench.decoder.on_verdict;
  env.bench.decoder.on_verdict = [log](uint64_t at, int tag, bool pass, uint16_t info) {
    log->emplace_back(at, tag);
    if (log->chained) log->chained(at, tag, pass, info);
  };
  return log;
}

// Common setup of S1 and S2: first polls after the read is done, die 1 never
// timed out while it is held, and the short data-out of SLC
void fail_poll_setup(RrsEnv& env, Setup& setup) {
  setup.die_last = 1;
  setup.poll_limit = 0;
  env.start(setup);
  env.configure(setup);
  env.write(RYG_RRS_POLL_DELAY, static_cast<uint32_t>(env.profile.t_read + 16));
  program_short_data_out(env, 0);
  env.bench.tolerate(status_bit(RYG_RRS_ST_STATUS_FAIL));
}

// Runs until die 1 has read, then holds it busy
void hold_other_die(RrsEnv& env, const RrsRequest& other) {
  env.run_until([&]() { return !reads_of(env, 1, other.row).empty(); }, 200000,
                "the array read of die 1");
  env.bench.dies[1].set_rb_stuck(true);
}

// ----------------------------------------------------------------------------
// S1: a delivery cut by another die's status fail reruns with a new credit
// and tag
// ----------------------------------------------------------------------------
TestRegistration s1("s1_cut_delivery_new_life", [](RrsEnv& env) {
  Setup setup;
  setup.slots = 1;
  fail_poll_setup(env, setup);

  const RrsRequest first = env.request(0, kPtSlc, 320, 1);
  const RrsRequest other = env.request(1, kPtSlc, 32, 1);
  env.bench.dies[1].fail_next_reads(1);
  const auto placed = place_fail_poll(env);
  const auto verdicts = record_verdicts(env);
  env.submit(first);
  env.submit(other);
  hold_other_die(env, other);

  // The next poll of die 0 is the ready poll of A's read
  env.run_until([&]() { return !reads_of(env, 0, first.row).empty(); }, 200000,
                "the array read of die 0");
  placed->armed = true;
  env.run_until([&]() { return placed->closed; }, 20000, "the flush of die 1's status fail");
  check_credits(env, "after the flush");
  const FailTiming timing = fail_timing(env);

  drain_counting_credits(env);
  env.bench.monitors.pop_back();
  verdicts->restore(env);
  env.expect_completion(first, kOk, 1);
  env.expect_completion(other, RYG_RRS_ST_STATUS_FAIL, 1);
  expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");

  // A's first delivery ends with the closing beat, whose zero LLRs the
  // decoder stand-in checks
  const auto& deliveries = env.bench.decoder.deliveries;
  const bool cut = !deliveries.empty() && deliveries[0].aborted;
  env.expect(cut, format("the flush did not cut A's delivery after a beat: %s",
                         describe(timing).c_str()));
  if (cut) {
    env.expect(!deliveries[0].beats.empty() && deliveries[0].beats.size() < 320,
               format("cut delivery sent %zu data beats", deliveries[0].beats.size()));
    env.expect(deliveries.size() == 2, format("%zu deliveries, expected 2", deliveries.size()));
    env.expect(cut_deliveries(env) == 1,
               format("%d cut deliveries, expected 1", cut_deliveries(env)));

    // Rerun on a new credit, which the decoder stand-in counts, and a new
    // tag: another one, or the same once the late verdict has freed it
    if (deliveries.size() >= 2) {
      const Delivery& rerun = deliveries[1];
      env.expect(!rerun.aborted && rerun.beats.size() == 320,
                 format("rerun sent %zu beats%s", rerun.beats.size(),
                        rerun.aborted ? ", cut" : ""));
      bool freed = false;
      for (const auto& verdict : *verdicts)
        freed = freed || (verdict.second == deliveries[0].tag &&
                          verdict.first > deliveries[0].last_cycle &&
                          verdict.first < rerun.first_cycle);
      env.expect(rerun.tag != deliveries[0].tag || freed,
                 format("rerun takes tag %d of the cut delivery before its verdict",
                        deliveries[0].tag));
    }

    // The verdict of the cut delivery is late
    env.expect(env.read(RYG_RRS_CNT_STRAY_VERDICTS) == 1,
               "the verdict of the cut delivery was not counted as late");
    expect_irq(env, RYG_RRS_IRQ_STRAY, "STRAY");
    env.expect(env.read(RYG_RRS_CNT_DELIVERIES) == 2, "CNT_DELIVERIES is not 2");
  }
  expect_all_returned(env);
});

// ----------------------------------------------------------------------------
// S2: a soft update read cut by another die's status fail restarts the soft
// attempt
// ----------------------------------------------------------------------------
TestRegistration s2("s2_cut_soft_read_restarts", [](RrsEnv& env) {
  Setup setup;
  fail_poll_setup(env, setup);

  // Hard attempt fails, soft attempt passes
  const RrsRequest request = env.request(0, kPtSlc, 160, 1, true);
  const RrsRequest other = env.request(1, kPtSlc, 32, 1);
  env.bench.dies[1].fail_next_reads(1);
  const auto placed = place_fail_poll(env);
  env.submit(request, {false, true});
  env.submit(other);
  hold_other_die(env, other);

  // Third array read of the row is soft read k = 2, whose ready poll is next
  env.run_until([&]() { return reads_of(env, 0, request.row).size() == 3; }, 400000,
                "soft read k = 2");
  const size_t reads_before = reads_of(env, 0, request.row).size();
  const size_t bursts_before = data_bursts(env, 0).size();
  placed->armed = true;
  env.run_until([&]() { return placed->closed; }, 20000, "the flush of die 1's status fail");
  const FailTiming timing = fail_timing(env);

  drain_counting_credits(env);
  env.bench.monitors.pop_back();
  const RrsCompletion* got = env.expect_completion(request, kOk, 1);
  if (got) env.expect(got->soft_started, "completion without soft_started");
  env.expect_completion(other, RYG_RRS_ST_STATUS_FAIL, 1);
  expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");

  // The flush cut the data-out of soft read k = 2 after some beats
  const auto bursts = data_bursts(env, 0);
  const PhyBurst* cut_burst = bursts.size() > bursts_before ? bursts[bursts_before] : nullptr;
  const bool cut = cut_burst != nullptr && cut_burst->flushed && !cut_burst->complete &&
                   !cut_burst->beats.empty() && cut_burst->beats.size() < 160;
  env.expect(cut, format("the flush did not cut soft read k = 2 after a beat: %s",
                         describe(timing).c_str()));

  // Seven soft data-outs after the cut, the last one delivering
  size_t after = 0;
  for (size_t index = bursts_before; index < bursts.size(); ++index)
    after += bursts[index]->complete ? 1 : 0;
  env.expect(after == 7, format("%zu soft data-outs after the cut, expected 7", after));

  // Soft reads from the restart at k = 3, centre 0 and step 3
  const auto reads = reads_of(env, 0, request.row);
  const int order[7] = {3, 2, 4, 1, 5, 0, 6};
  const int step = setup.soft_step;
  env.expect(reads.size() == reads_before + 7,
             format("%zu array reads after the cut, expected 7", reads.size() - reads_before));
  for (size_t index = reads_before; index < reads.size() && index < reads_before + 7; ++index) {
    const int expected = (order[index - reads_before] - 3) * step;
    const int applied = reads[index]->offsets[static_cast<size_t>(level_index(0, 0))];
    env.expect(applied == expected, format("soft read %zu after the cut at %d, expected %d",
                                           index - reads_before, applied, expected));
  }
  env.expect(env.bench.decoder.deliveries.size() == 2, "expected a hard and a soft delivery");
  env.expect(cut_deliveries(env) == 0, "a delivery was cut");
  expect_all_returned(env);
});

// ----------------------------------------------------------------------------
// S3: abort as the first beats of a hard delivery arrive, one slot
// ----------------------------------------------------------------------------
TestRegistration s3("s3_abort_window_credit", [](RrsEnv& env) {
  Setup setup;
  setup.slots = 1;
  env.start(setup);
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_ABORTED));
  env.bench.phy.dout_latency = 1 + static_cast<int>(env.seed % 3);
  env.bench.decoder.latency_min = 200;
  env.bench.decoder.latency_max = 220;

  const RrsRequest request = env.request(0, kPtSlc, 200, 1);
  env.submit(request);
  until_command(env, 0, env.profile.column_confirm, "the data-out");

  // The write lands from a few cycles before the first beat to a few after
  env.bench.run(env.seed % 8);
  env.bench.abort();
  env.expect_completion(request, RYG_RRS_ST_ABORTED);
  env.expect(!env.bench.decoder.delivery_open(), "a delivery is open after the abort");

  // A delivery that started ends with its closing beat and holds its tag
  // until the consumer's verdict
  const auto& deliveries = env.bench.decoder.deliveries;
  for (const auto& delivery : deliveries)
    env.expect(delivery.aborted || delivery.beats.size() == 200,
               format("delivery with tag %d of %zu beats has no closing beat", delivery.tag,
                      delivery.beats.size()));
  const uint32_t tags = RYG_RRS_TAGS_RESERVED(env.read(RYG_RRS_TAGS));
  if (!deliveries.empty() && env.bench.decoder.verdicts_owed() > 0)
    env.expect((tags >> deliveries[0].tag) & 1,
               format("tag %d free before its verdict, TAGS %04X", deliveries[0].tag, tags));
  check_credits(env, "after the abort");

  env.bench.decoder.latency_min = 3;
  env.bench.decoder.latency_max = 24;
  env.wait_idle(2000);
  drain_counting_credits(env);
  expect_all_returned(env);

  const RrsRequest after = env.request(0, kPtTlcUpper, 64, 1);
  env.submit(after);
  drain_counting_credits(env);
  env.expect_completion(after, kOk, 1);
  expect_all_returned(env);
});

// ----------------------------------------------------------------------------
// S4 and S8: a poll of an owned die cut by another die's error
// ----------------------------------------------------------------------------
// Die 0 is held busy, so its owner keeps polling. Die 1's long data-out then
// stops while a poll of die 0 waits behind it, and the watchdog ends the
// data-out's owner. The flush cuts the waiting poll.
void flushed_poll(RrsEnv& env, bool fail) {
  Setup setup;
  setup.die_last = 1;
  setup.watchdog = 200;
  env.start(setup);
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_PHY_TIMEOUT) | status_bit(RYG_RRS_ST_STATUS_FAIL));

  const RrsRequest request = env.request(0, kPtMlcUpper, 64, 1);
  const RrsRequest other = env.request(1, kPtSlc, 640, 1);
  if (fail) env.bench.dies[0].fail_next_reads(1);
  env.submit(request);
  until_command(env, 0, env.profile.read_confirm, "the array read of die 0");
  env.bench.dies[0].set_rb_stuck(true);
  env.submit(other);

  env.run_until(
      [&]() {
        const auto& bursts = env.bench.phy.bursts;
        return env.bench.phy.in_dout() && bursts.back().target == 1 && !bursts.back().status &&
               env.bench.phy.burst_beats_sent() >= 60 && env.bench.phy_cmd_valid &&
               RYG_RRS_PHY_ENTRY_TARGET(env.bench.phy_cmd_entry) == 0;
      },
      100000, "a poll of die 0 behind the data-out of die 1");
  env.expect(RYG_RRS_PHY_ENTRY_KIND(env.bench.phy_cmd_entry) == RYG_RRS_PHY_CMD &&
                 RYG_RRS_PHY_ENTRY_ARG(env.bench.phy_cmd_entry) == env.profile.status_row_cmd,
             "the entry of die 0 behind the data-out is not a poll");
  env.bench.phy.stall_burst(static_cast<int>(env.bench.phy.bursts.size()) - 1,
                            env.bench.phy.burst_beats_sent() + 1);
  env.bench.dies[0].set_rb_stuck(false);
  const uint64_t flushes = env.bench.phy.flush_cycles.size();
  env.run_until([&]() { return env.bench.phy.flush_cycles.size() > flushes; }, 2000,
                "the watchdog flush");
  env.expect(RYG_RRS_STATUS_UNKNOWN(env.status()) & 1, "die 0 known after its poll was cut");
  const uint64_t polls = env.bench.dies[0].status_reads();

  drain_counting_credits(env, 100000);
  env.expect(env.bench.dies[0].status_reads() > polls, "die 0 was not polled after the flush");
  env.expect_completion(request, fail ? RYG_RRS_ST_STATUS_FAIL : kOk, 1);
  env.expect_completion(other, RYG_RRS_ST_PHY_TIMEOUT, 1);
  if (fail) {
    env.expect(data_bursts(env, 0).empty(), "data-out of a read that failed");
    expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  }
  expect_all_returned(env);
}

TestRegistration s4("s4_flushed_poll", [](RrsEnv& env) { flushed_poll(env, false); });

TestRegistration s8("s8_ready_fail_unknown_owned", [](RrsEnv& env) { flushed_poll(env, true); });

// ----------------------------------------------------------------------------
// S5: errors on the poll of an unknown die that no request owns
// ----------------------------------------------------------------------------
TestRegistration s5("s5_unknown_die_poll_error", [](RrsEnv& env) {
  Setup setup;
  setup.watchdog = 200;
  env.start(setup);
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_ABORTED) | status_bit(RYG_RRS_ST_PHY_TIMEOUT) |
                     status_bit(RYG_RRS_ST_PHY_LENGTH));

  for (int round = 0; round < 2; ++round) {
    const bool by_length = round == 1;
    const RrsRequest first = env.request(1, kPtSlc, 64, 1);
    env.submit(first);
    until_command(env, 1, env.profile.read_confirm, "the array read of die 1");
    env.bench.abort();
    env.wait_idle(2000);
    env.drain();
    env.expect_completion(first, RYG_RRS_ST_ABORTED);
    env.expect(RYG_RRS_STATUS_UNKNOWN(env.status()) & 2, "die 1 known after the abort");

    // The next burst is the poll of die 1
    const int burst = static_cast<int>(env.bench.phy.bursts.size());
    if (by_length) env.bench.phy.inject_length_fault(burst, LengthFault::kLate);
    else env.bench.phy.stall_burst(burst, 0);
    const uint64_t flushes = env.bench.phy.flush_cycles.size();
    const RrsRequest waiting = env.request(1, kPtSlc, 64, 1);
    env.submit(waiting);
    env.run_until([&]() { return env.bench.completion(waiting.tag) != nullptr; }, 20000,
                  "the completion of the waiting request");
    env.expect_completion(waiting, by_length ? RYG_RRS_ST_PHY_LENGTH : RYG_RRS_ST_PHY_TIMEOUT, 0);
    env.expect(static_cast<int>(env.bench.phy.bursts.size()) > burst &&
                   env.bench.phy.bursts[static_cast<size_t>(burst)].status,
               "the first burst after the abort is not a poll");

    // One flush for the error and none after it
    env.bench.run(2000);
    const uint64_t more = env.bench.phy.flush_cycles.size() - flushes;
    env.expect(more == 1, format("%llu flushes after the poll error, expected 1",
                                 static_cast<unsigned long long>(more)));
    env.expect(!(env.status() & RYG_RRS_STATUS_BUSY), "STATUS.BUSY set after the poll error");
    expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  }
  const RrsRequest after = env.request(1, kPtSlc, 64, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
});

// ----------------------------------------------------------------------------
// S6: two TLC levels on one level-change template
// ----------------------------------------------------------------------------
TestRegistration s6("s6_named_level_shared_template", [](RrsEnv& env) {
  Setup setup;
  setup.tables.modes = 0x5;
  env.start(setup);
  env.configure(setup);

  // Template of levels 2 and 5: level 2 by DIN_OFFSET, level 5 by DIN_LEVEL
  const VendorProfile& profile = env.profile;
  int next = env.tables.templates_used;
  const int shared = next;
  auto place = [&](unsigned kind, unsigned arg) {
    env.write(RYG_RRS_TEMPLATE(next), RYG_RRS_TPL(kind, arg));
    ++next;
  };
  const int levels[2] = {2, 5};
  for (int level : levels) {
    place(RYG_RRS_TPL_CMD, profile.feature_cmd);
    place(RYG_RRS_TPL_ADDR, profile.feature_addr(2, level));
    for (int param = 0; param < 4; ++param) {
      if (param != profile.offset_param) place(RYG_RRS_TPL_DIN, profile.param_fill);
      else if (level == 2) place(RYG_RRS_TPL_DIN_OFFSET, 0);
      else place(RYG_RRS_TPL_DIN_LEVEL, 5);
    }
    place(RYG_RRS_TPL_WAIT, static_cast<unsigned>(profile.t_feat + 1));
  }
  place(RYG_RRS_TPL_END, 0);
  for (int level : levels) {
    const int index = level_index(2, level);
    const uint32_t word = env.tables.level_word0[static_cast<size_t>(index)];
    env.write(RYG_RRS_LEVEL_W0(index), (word & ~0x7Fu) | RYG_RRS_LW0_CHANGE_START(shared));
  }

  // Step 1 moves level 5 alone
  for (int level = 0; level < 15; ++level) {
    env.set_retry(0, level, 0);
    env.set_retry(1, level, level == 5 ? 7 : 0);
  }
  const int tracked[2][7] = {{4, 4, -9, 4, 4, 11, 4}, {-3, -3, 5, -3, -3, -13, -3}};
  for (int level = 0; level < 7; ++level) {
    env.set_tracked(3, level, tracked[0][level]);
    env.set_tracked(4, level, tracked[1][level]);
  }

  // Die 0 reads the middle page (levels 1 and 5), die 1 the upper (0, 2, 4, 6)
  RrsRequest middle = env.request(0, kPtTlcMiddle, 64, 2);
  middle.group = 3;
  RrsRequest upper = env.request(1, kPtTlcUpper, 64, 2);
  upper.group = 4;
  env.submit(middle, {false, true});
  env.submit(upper, {false, true});
  env.drain();
  env.expect_completion(middle, kOk, 2);
  env.expect_completion(upper, kOk, 2);

  // Level 2 keeps its own offset on every read. On die 0 level 5 is masked
  // and moves at attempt 1. On die 1 level 5 is written only with level 2,
  // which does not change at attempt 1.
  struct Expect {
    const RrsRequest* request;
    int level2[2];
    int level5[2];
  };
  const Expect cases[2] = {{&middle, {-9, -9}, {11, 18}}, {&upper, {5, 5}, {-13, -13}}};
  for (const auto& check : cases) {
    const auto reads = reads_of(env, check.request->die, check.request->row);
    env.expect(reads.size() == 2, format("die %d made %zu reads, expected 2", check.request->die,
                                         reads.size()));
    for (size_t index = 0; index < reads.size() && index < 2; ++index) {
      const int level2 = reads[index]->offsets[static_cast<size_t>(level_index(2, 2))];
      const int level5 = reads[index]->offsets[static_cast<size_t>(level_index(2, 5))];
      env.expect(level2 == check.level2[index],
                 format("die %d read %zu level 2 at %d, expected %d", check.request->die, index,
                        level2, check.level2[index]));
      env.expect(level5 == check.level5[index],
                 format("die %d read %zu level 5 at %d, expected %d", check.request->die, index,
                        level5, check.level5[index]));
    }
  }
});

// ----------------------------------------------------------------------------
// S7: a data-out template with no DOUT
// ----------------------------------------------------------------------------
TestRegistration s7("s7_template_without_dout", [](RrsEnv& env) {
  Setup setup;
  setup.watchdog = 3000;
  env.start(setup);
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_PHY_TIMEOUT));

  // SLC data-out template without its DOUT
  const VendorProfile& profile = env.profile;
  const int empty = env.tables.templates_used;
  int next = empty;
  auto place = [&](unsigned kind, unsigned arg) {
    env.write(RYG_RRS_TEMPLATE(next), RYG_RRS_TPL(kind, arg));
    ++next;
  };
  place(RYG_RRS_TPL_CMD, profile.column_cmd);
  place(RYG_RRS_TPL_ADDR_COL, 0);
  place(RYG_RRS_TPL_ADDR_COL, 1);
  for (unsigned byte = 0; byte < 3; ++byte) place(RYG_RRS_TPL_ADDR_ROW, byte);
  place(RYG_RRS_TPL_CMD, profile.column_confirm);
  place(RYG_RRS_TPL_WAIT, 4);
  place(RYG_RRS_TPL_END, 0);
  const uint32_t good = env.tables.mode_word[0];
  env.write(RYG_RRS_MODE(0), (good & ~0x7F00u) | RYG_RRS_MODE_DOUT_START(empty));

  env.bench.completions.ready_probability = 1.0;
  const RrsRequest request = env.request(0, kPtSlc, 64, 1);
  env.submit(request);
  until_command(env, 0, profile.column_confirm, "the data-out template");
  const uint64_t wait_at = env.bench.phy.entries.back().cycle;
  env.run_until([&]() { return env.bench.completion(request.tag) != nullptr; }, 4000,
                "the completion");
  env.expect_completion(request, RYG_RRS_ST_PHY_TIMEOUT, 1);
  const uint64_t took = env.bench.completions.taken.back().cycle - wait_at;
  env.expect(took < 100, format("completion %llu cycles after the template's END, watchdog %u",
                                static_cast<unsigned long long>(took), setup.watchdog));
  env.expect(data_bursts(env, 0).empty(), "a data burst without a DOUT");
  expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  env.wait_idle(2000);
  env.drain();

  // Good tables again
  env.write(RYG_RRS_MODE(0), good);
  std::vector<RrsRequest> sent;
  for (int die = 0; die < 2; ++die) {
    sent.push_back(env.request(die, kPtSlc, 64, 1));
    env.submit(sent.back());
  }
  sent.push_back(env.request(0, kPtTlcLower, 64, 1));
  env.submit(sent.back());
  env.drain();
  for (const auto& after : sent) env.expect_completion(after, kOk, 1);
});

// ----------------------------------------------------------------------------
// S9: closing beat of a delivery with a length error
// ----------------------------------------------------------------------------
TestRegistration s9("s9_length_error_closing_beat", [](RrsEnv& env) {
  Setup setup;
  setup.slots = 2;
  env.start(setup);
  env.configure(setup);
  env.bench.tolerate(status_bit(RYG_RRS_ST_PHY_LENGTH));

  const LengthFault faults[2] = {LengthFault::kLate, LengthFault::kEarly};
  const int beats = 100;
  const int early = 40;
  for (int index = 0; index < 2; ++index) {
    const RrsRequest request = env.request(2, kPtTlcLower, beats, 1);
    env.submit(request);
    until_command(env, 2, env.profile.column_cmd, "the data-out");
    env.bench.phy.inject_length_fault(static_cast<int>(env.bench.phy.bursts.size()),
                                      faults[index], early);
    const size_t before = env.bench.decoder.deliveries.size();
    drain_counting_credits(env);
    env.expect_completion(request, RYG_RRS_ST_PHY_LENGTH);

    const auto& deliveries = env.bench.decoder.deliveries;
    env.expect(deliveries.size() == before + 1,
               format("%zu deliveries for the request", deliveries.size() - before));
    if (deliveries.size() == before + 1) {
      const Delivery& delivery = deliveries.back();
      const size_t data = index == 0 ? beats - 1 : early - 1;
      env.expect(delivery.aborted, format("%s flag: the delivery has no closing beat",
                                          index == 0 ? "missing" : "early"));
      env.expect(delivery.beats.size() == data,
                 format("%s flag: %zu data beats before the closing beat, expected %zu",
                        index == 0 ? "missing" : "early", delivery.beats.size(), data));
    }
    expect_irq(env, RYG_RRS_IRQ_PHY_ERROR, "PHY_ERROR");
  }
  env.expect(env.read(RYG_RRS_CNT_STRAY_VERDICTS) == 2,
             "the verdicts of the two cut deliveries were not counted as late");
  expect_all_returned(env);

  const RrsRequest after = env.request(2, kPtTlcLower, beats, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
});

// ----------------------------------------------------------------------------
// S12: no hard attempt, the soft attempt first
// ----------------------------------------------------------------------------
TestRegistration s12("s12_hard_limit_zero_soft", [](RrsEnv& env) {
  env.start();
  Setup setup;
  env.configure(setup);

  const RrsRequest request = env.request(0, kPtSlc, 96, 0, true);
  env.submit(request, {true});
  env.drain();
  const RrsCompletion* got = env.expect_completion(request, kOk, 0);
  if (got) env.expect(got->soft_started, "completion without soft_started");
  const auto reads = reads_of(env, 0, request.row);
  const int order[7] = {3, 2, 4, 1, 5, 0, 6};
  env.expect(reads.size() == 7, format("%zu reads, expected the 7 soft reads", reads.size()));
  for (size_t index = 0; index < reads.size() && index < 7; ++index) {
    const int expected = (order[index] - 3) * setup.soft_step;
    const int applied = reads[index]->offsets[static_cast<size_t>(level_index(0, 0))];
    env.expect(applied == expected,
               format("soft read %zu at %d, expected %d", index, applied, expected));
  }
  env.expect(env.bench.decoder.deliveries.size() == 1, "expected the soft delivery alone");

  // Soft step 25 needs 150 codes, the level has 127
  env.set_llr_table(3, 25, setup.llr_scale,
                    {1900, 1300, 800, 350, -350, -800, -1300, -1900});
  const size_t reads_before = env.bench.dies.reads.size();
  const size_t entries_before = env.bench.phy.entries.size();
  RrsRequest narrow = env.request(0, kPtSlc, 96, 0, true);
  narrow.llr_table = 3;
  env.submit(narrow);
  env.drain();
  env.expect_completion(narrow, RYG_RRS_ST_SOFT_RANGE, 0);
  env.expect(env.bench.dies.reads.size() == reads_before, "SOFT_RANGE request read the page");
  env.expect(env.bench.phy.entries.size() == entries_before,
             "SOFT_RANGE request issued PHY entries");
});

// ----------------------------------------------------------------------------
// S13 and S10: a CMD write in the cycle a request transfers
// ----------------------------------------------------------------------------
// The queued request is presented in the access cycle of the next CMD write,
// so it transfers at the edge that ends the write
struct SameCycle {
  uint64_t access = 0;
};

void present_with_cmd(RrsEnv& env, SameCycle& seen) {
  env.bench.requests.gap_probability = 0.0;
  env.bench.requests.paused = true;
  env.bench.monitors.push_back([&env, &seen]() {
    const ApbOut& out = env.bench.apb.out;
    if (seen.access == 0 && out.psel && !out.penable && out.pwrite && out.paddr == RYG_RRS_CMD) {
      seen.access = env.bench.cycle + 1;
      env.bench.requests.paused = false;
    }
  });
}

TestRegistration s13("s13_abort_meets_request", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.tolerate(status_bit(RYG_RRS_ST_ABORTED));
  env.bench.run(10);

  SameCycle seen;
  present_with_cmd(env, seen);
  const RrsRequest request = env.request(0, kPtSlc, 64, 1);
  env.submit(request);
  env.bench.abort();
  env.bench.monitors.pop_back();
  env.bench.requests.paused = false;
  const HostRequest* host = host_of(env, request);
  env.expect(host != nullptr && host->accepted == seen.access,
             format("request accepted at cycle %llu, CMD.ABORT access at cycle %llu",
                    static_cast<unsigned long long>(host ? host->accepted : 0),
                    static_cast<unsigned long long>(seen.access)));
  env.wait_idle(2000);
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_ABORTED, 0);

  const RrsRequest after = env.request(0, kPtSlc, 64, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
});

TestRegistration s10("s10_restore_waits", [](RrsEnv& env) {
  env.start();
  Setup setup;
  env.configure(setup);
  for (int level = 0; level < 15; ++level) env.set_tracked(5, level, level % 2 ? 9 : -11);

  // Nonzero offsets on every die
  std::vector<RrsRequest> sent;
  for (int die = 0; die < 4; ++die) {
    RrsRequest request = env.request(die, die % 2 ? kPtMlcUpper : kPtTlcUpper, 64, 1);
    request.group = 5;
    sent.push_back(request);
    env.submit(request, {true});
  }
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk, 1);
  env.expect(!(env.status() & RYG_RRS_STATUS_BUSY), "STATUS.BUSY set before the restore");

  // RESTORE and a request in one cycle
  SameCycle seen;
  present_with_cmd(env, seen);
  RrsRequest request = env.request(0, kPtTlcMiddle, 64, 1);
  request.group = 5;
  env.submit(request, {true});
  env.bench.restoring = true;
  bool refused = env.bench.write(RYG_RRS_CMD, RYG_RRS_CMD_RESTORE);
  env.bench.monitors.pop_back();
  env.bench.requests.paused = false;
  env.expect(!refused, "RESTORE written with STATUS.BUSY clear was refused");
  const HostRequest* host = host_of(env, request);
  env.expect(host != nullptr && host->accepted == seen.access,
             format("request accepted at cycle %llu, CMD.RESTORE access at cycle %llu",
                    static_cast<unsigned long long>(host ? host->accepted : 0),
                    static_cast<unsigned long long>(seen.access)));

  uint64_t restore_done = 0;
  env.run_until(
      [&]() {
        if (env.bench.cycle % 16 != 0) return false;
        if (env.read(RYG_RRS_IRQ_STATUS) & RYG_RRS_IRQ_RESTORE_DONE) restore_done = env.bench.cycle;
        return restore_done != 0;
      },
      200000, "RESTORE_DONE");
  env.bench.restoring = false;
  env.drain();
  env.expect_completion(request, kOk, 1);
  uint64_t completed = 0;
  for (const auto& record : env.bench.completions.taken)
    if (record.completion.tag == request.tag) completed = record.cycle;
  env.expect(completed != 0 && completed < restore_done,
             format("request completed at cycle %llu, restore done by cycle %llu",
                    static_cast<unsigned long long>(completed),
                    static_cast<unsigned long long>(restore_done)));

  // The request read at its tracked offsets, the restore wrote 0 after it
  const auto reads = reads_of(env, 0, request.row);
  env.expect(reads.size() == 1, format("%zu reads of the request", reads.size()));
  if (!reads.empty())
    env.expect(reads[0]->offsets[static_cast<size_t>(level_index(2, 1))] == 9,
               format("request read TLC level 1 at %d, expected 9",
                      reads[0]->offsets[static_cast<size_t>(level_index(2, 1))]));
  env.expect(!(env.status() & RYG_RRS_STATUS_RESTORE_FAILED), "STATUS.RESTORE_FAILED set");
  for (int die = 0; die < 4; ++die)
    for (int mode = 0; mode < 3; ++mode)
      for (int level = 0; level < mode_levels(mode); ++level)
        env.expect(env.bench.dies[die].applied_offset(level_index(mode, level)) == 0,
                   format("die %d mode %d level %d left at %d", die, mode, level,
                          env.bench.dies[die].applied_offset(level_index(mode, level))));

  // RESTORE while a request runs
  const RrsRequest busy = env.request(1, kPtSlc, 640, 1);
  env.submit(busy);
  env.run_until([&]() { return env.bench.find_request(busy.tag) != nullptr; }, 2000,
                "acceptance");
  env.run_until([&]() { return (env.status() & RYG_RRS_STATUS_BUSY) != 0; }, 64, "STATUS.BUSY");
  refused = env.bench.write(RYG_RRS_CMD, RYG_RRS_CMD_RESTORE);
  env.expect(refused, "RESTORE written with STATUS.BUSY set got no PSLVERR");
  env.drain();
  env.expect_completion(busy, kOk, 1);
});

}  // namespace
}  // namespace tb::rrs
