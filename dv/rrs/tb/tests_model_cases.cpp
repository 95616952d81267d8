// ============================================================================
// tests_model_cases.cpp
// Counterexamples of the protocol models as directed tests
// ============================================================================

#include <cstdio>
#include <memory>

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;

uint32_t status_bit(int status) { return 1u << status; }

unsigned long long wide(uint64_t value) { return static_cast<unsigned long long>(value); }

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

// Completions of one request taken by the host
int completions_of(RrsEnv& env, const RrsRequest& request) {
  int count = 0;
  for (const auto& record : env.bench.completions.taken)
    count += record.completion.tag == request.tag ? 1 : 0;
  return count;
}

uint64_t completion_cycle(RrsEnv& env, const RrsRequest& request) {
  for (const auto& record : env.bench.completions.taken)
    if (record.completion.tag == request.tag) return record.cycle;
  return 0;
}

int bits_set(uint32_t value) {
  int count = 0;
  for (; value != 0; value &= value - 1) ++count;
  return count;
}

// ----------------------------------------------------------------------------
// M3: a PHY error that reaches the scheduler after its request completed
// ----------------------------------------------------------------------------
// Seven holders on dies 1 to 3 wait for slow verdicts, so A on die 0 takes
// the last free context and B, presented behind A, can only take A's context
// once the host has taken A's completion. Die 0 is held busy after A's
// array read, so A's first poll shows busy at POLL_LIMIT 1, and that poll's
// status beat comes dout_latency cycles after its DOUT, around the cycle the
// watchdog expires on the outstanding DOUT.
constexpr uint32_t kWatchdog = 200;
constexpr int kHolders = static_cast<int>(RYG_RRS_CONTEXTS) - 1;
constexpr int kHolderLatency = 12000;

struct BusyPoll {
  int latency = 1;
  bool armed = false;
  bool taken = false;      // the DOUT of A's poll was presented with the latency
  bool released = false;   // die 0 let go once the poll's burst ended
  size_t burst = 0;
};

struct MeetingRun {
  int offset = 0;          // status beat latency less WATCHDOG
  uint64_t dout = 0;       // acceptance of the poll's DOUT
  uint64_t beat = 0;       // status beat, 0 when none arrived
  uint64_t flush = 0;      // first flush after the DOUT, 0 when none
  int status = -1;
  int count = 0;
  uint64_t a_taken = 0;
  uint64_t b_accepted = 0;
  bool meeting = false;
  uint32_t context = 0;    // STATUS.RUNNING bit of A, then of B
};

MeetingRun error_after_completion(RrsEnv& env, int offset) {
  MeetingRun run;
  run.offset = offset;
  Setup setup;
  setup.slots = 8;
  setup.watchdog = kWatchdog;
  setup.poll_limit = 1;
  setup.verdict_timeout = 0;
  env.start(setup);
  env.configure(setup);
  env.write(RYG_RRS_POLL_DELAY, static_cast<uint32_t>(env.profile.t_read + 16));
  env.bench.tolerate(status_bit(RYG_RRS_ST_DIE_TIMEOUT) | status_bit(RYG_RRS_ST_PHY_TIMEOUT));
  env.bench.completions.ready_probability = 1.0;
  env.bench.requests.gap_probability = 0.0;
  const std::string where = format("offset %+d", offset);

  // Die 0 known
  const RrsRequest known = env.request(0, kPtSlc, 32, 1);
  env.submit(known);
  env.drain();
  env.expect_completion(known, kOk, 1);

  // Holders in every context but one
  env.bench.decoder.latency_min = kHolderLatency;
  env.bench.decoder.latency_max = kHolderLatency;
  const size_t deliveries = env.bench.decoder.deliveries.size();
  std::vector<RrsRequest> holders;
  for (int index = 0; index < kHolders; ++index) {
    holders.push_back(env.request(1 + index % 3, kPtSlc, 32, 1));
    env.submit(holders.back());
  }
  env.run_until(
      [&]() {
        return env.bench.decoder.deliveries.size() >= deliveries + kHolders &&
               !env.bench.decoder.delivery_open() && !env.bench.phy.busy();
      },
      60000, "the holders' deliveries");
  env.bench.run(40);
  const uint32_t holding = RYG_RRS_STATUS_RUNNING(env.status());
  env.expect(bits_set(holding) == kHolders,
             format("%s: STATUS.RUNNING %02X with %d holders", where.c_str(), holding, kHolders));
  env.bench.decoder.latency_min = 3;
  env.bench.decoder.latency_max = 24;

  // Poll of A with its status beat placed around the expiry
  auto poll = std::make_shared<BusyPoll>();
  poll->latency = static_cast<int>(kWatchdog) + offset;
  env.bench.monitors.push_back([&env, poll]() {
    RrsBench& bench = env.bench;
    const uint32_t entry = bench.phy_cmd_entry;
    const bool status_dout = bench.phy_cmd_valid &&
                             RYG_RRS_PHY_ENTRY_KIND(entry) == RYG_RRS_PHY_DOUT &&
                             RYG_RRS_PHY_ENTRY_ARG(entry) == 1 &&
                             RYG_RRS_PHY_ENTRY_TARGET(entry) == 0;
    if (poll->armed && !poll->taken && status_dout) {
      poll->taken = true;
      poll->burst = bench.phy.bursts.size();
    }
    bench.phy.dout_latency = poll->taken && !poll->released && status_dout ? poll->latency : 1;
    // Die 0 is let go once the poll's burst has ended, its status taken
    if (poll->taken && !poll->released && bench.phy.bursts.size() > poll->burst &&
        !(bench.phy.bursts.size() == poll->burst + 1 && bench.phy.in_dout())) {
      poll->released = true;
      bench.dies[0].set_rb_stuck(false);
    }
  });

  const RrsRequest first = env.request(0, kPtSlc, 32, 1);
  const RrsRequest second = env.request(0, kPtSlc, 32, 1);
  env.submit(first);
  env.run_until([&]() { return accepted(env, first); }, 2000, "the acceptance of A");
  // A request shows in STATUS a few cycles after its acceptance
  env.bench.run(8);
  const uint32_t with_first = RYG_RRS_STATUS_RUNNING(env.status());
  const uint32_t context = with_first & ~holding;
  run.context = context;
  env.expect(bits_set(context) == 1,
             format("%s: A holds contexts %02X", where.c_str(), context));
  env.submit(second);
  until_command(env, 0, env.profile.read_confirm, "the array read of A");
  env.bench.dies[0].set_rb_stuck(true);
  poll->armed = true;

  // Completion of A, B in the freed context
  env.run_until([&]() { return accepted(env, second); }, 20000, "the acceptance of B");
  env.bench.run(8);
  const uint32_t with_second = RYG_RRS_STATUS_RUNNING(env.status());
  env.expect((with_second & ~holding) == context,
             format("%s: B in contexts %02X, A was in %02X", where.c_str(),
                    with_second & ~holding, context));
  env.bench.run(400);

  // Timing of the poll, its beat and the flush
  if (poll->taken && poll->burst < env.bench.phy.bursts.size()) {
    const PhyBurst& burst = env.bench.phy.bursts[poll->burst];
    run.dout = env.bench.phy.entries[static_cast<size_t>(burst.entry)].cycle;
    if (!burst.beats.empty()) run.beat = burst.first_cycle;
    for (uint64_t flush : env.bench.phy.flush_cycles)
      if (flush > run.dout) {
        run.flush = flush;
        break;
      }
  } else {
    env.expect(false, format("%s: no poll of A was placed", where.c_str()));
  }
  run.a_taken = completion_cycle(env, first);
  run.b_accepted = host_of(env, second) ? host_of(env, second)->accepted : 0;

  env.drain();
  env.bench.monitors.pop_back();
  env.bench.phy.dout_latency = 1;

  // A completes once, with the status of the first event
  run.count = completions_of(env, first);
  const RrsCompletion* got = env.bench.completion(first.tag);
  run.status = got ? got->status : -1;
  env.expect(run.count == 1,
             format("%s: A completed %d times", where.c_str(), run.count));
  const uint64_t expiry = run.dout + kWatchdog;
  const bool beat_taken = run.beat != 0 && (run.flush == 0 || run.beat < run.flush);
  run.meeting = beat_taken && run.flush != 0;
  if (run.beat != 0 && run.beat + 1 < expiry) {
    // The beat restarts the count, so the watchdog never expires
    env.expect(run.status == RYG_RRS_ST_DIE_TIMEOUT,
               format("%s: A completed %d with its busy beat %lld cycles before the expiry, "
                      "expected DIE_TIMEOUT",
                      where.c_str(), run.status, static_cast<long long>(expiry - run.beat)));
    env.expect(run.flush == 0 || run.flush > run.beat + 300,
               format("%s: flush at cycle %llu after a busy beat at %llu that came before the "
                      "expiry",
                      where.c_str(), wide(run.flush), wide(run.beat)));
  } else if (!beat_taken || run.beat > expiry + 1) {
    env.expect(run.status == RYG_RRS_ST_PHY_TIMEOUT,
               format("%s: A completed %d with the watchdog expired first, expected PHY_TIMEOUT",
                      where.c_str(), run.status));
  } else {
    env.expect(run.status == RYG_RRS_ST_PHY_TIMEOUT || run.status == RYG_RRS_ST_DIE_TIMEOUT,
               format("%s: A completed %d where its busy beat met the expiry", where.c_str(),
                      run.status));
  }

  // B is not ended by A's error
  env.expect(completions_of(env, second) == 1,
             format("%s: B completed %d times", where.c_str(), completions_of(env, second)));
  const RrsCompletion* later = env.bench.completion(second.tag);
  if (later == nullptr || later->status != kOk)
    env.expect(false, format("%s: B completed with status %d, expected OK", where.c_str(),
                             later ? later->status : -1));
  for (const auto& holder : holders) env.expect_completion(holder, kOk, 1);

  std::printf("m3 offset %+d: poll DOUT %llu, expiry %llu, status beat %s, flush %s, A status %d "
              "taken %llu, B accepted %llu, context bit %02X%s\n",
              offset, wide(run.dout), wide(expiry),
              run.beat ? format("%llu", wide(run.beat)).c_str() : "none",
              run.flush ? format("%llu", wide(run.flush)).c_str() : "none", run.status,
              wide(run.a_taken), wide(run.b_accepted), run.context, run.meeting ? ", meeting" : "");
  return run;
}

TestRegistration m3("m3_error_after_completion", [](RrsEnv& env) {
  std::vector<int> meetings;
  for (int offset = -3; offset <= 6; ++offset) {
    const MeetingRun run = error_after_completion(env, offset);
    if (run.meeting) meetings.push_back(offset);
  }
  std::string list;
  for (int offset : meetings) list += format(" %+d", offset);
  std::printf("m3 offsets with the beat and the expiry met:%s\n",
              list.empty() ? " none" : list.c_str());
  env.expect(!meetings.empty(), "no offset made the busy beat meet the watchdog expiry");
});

// ----------------------------------------------------------------------------
// M4: CMD.ABORT meets the pick of a poll or of a read
// ----------------------------------------------------------------------------
// R on die 0 is released at a known cycle and CMD.ABORT is written a number of
// cycles later, so its access cycle walks from before R's acceptance to past
// R's first entry. With die 0 unknown R's first operation is a poll, with die
// 0 known it is a read.
constexpr uint64_t kFlushDelay = 8;

struct AbortWatch {
  uint64_t access = 0;      // access cycle of the CMD.ABORT write
  uint64_t flush = 0;       // first flush from the access on
  uint64_t irq = 0;         // first cycle irq is high after the access
  uint64_t first_entry = 0; // first entry of die 0 presented, 0 when none
  uint64_t from = 0;
  std::vector<std::string> stray;
};

std::shared_ptr<AbortWatch> watch_abort(RrsEnv& env) {
  auto watch = std::make_shared<AbortWatch>();
  watch->from = env.bench.cycle;
  env.bench.monitors.push_back([&env, watch]() {
    RrsBench& bench = env.bench;
    const ApbOut& out = bench.apb.out;
    if (watch->access == 0 && out.psel && !out.penable && out.pwrite &&
        out.paddr == RYG_RRS_CMD && out.pwdata == RYG_RRS_CMD_ABORT)
      watch->access = bench.cycle + 1;
    if (watch->access != 0 && watch->flush == 0 && bench.phy_flush &&
        bench.cycle >= watch->access && bench.cycle <= watch->access + kFlushDelay)
      watch->flush = bench.cycle;
    if (watch->access != 0 && watch->irq == 0 && bench.irq && bench.cycle > watch->access)
      watch->irq = bench.cycle;
    if (!bench.phy_cmd_valid) return;
    const int die = static_cast<int>(RYG_RRS_PHY_ENTRY_TARGET(bench.phy_cmd_entry));
    if (watch->first_entry == 0 && die == 0 && watch->access == 0) watch->first_entry = bench.cycle;
    if (watch->first_entry == 0 && die == 0 && watch->access != 0 && watch->flush == 0)
      watch->first_entry = bench.cycle;
    // After the abort's flush, or the cycles it may take when the channel
    // had nothing to flush, every entry is for a die a request waits for
    if (watch->access == 0) return;
    if (bench.cycle <= (watch->flush != 0 ? watch->flush : watch->access + kFlushDelay)) return;
    bool waited = false;
    for (const auto& host : bench.tracked)
      waited = waited || (!host.ended && !host.lost && host.request.die == die);
    if (!waited && watch->stray.size() < 4)
      watch->stray.push_back(format("cycle %llu: entry %06X for die %d, which no request waits for",
                                    wide(bench.cycle), bench.phy_cmd_entry, die));
  });
  return watch;
}

// Die 0 unknown: a request aborted after its array read
void make_unknown(RrsEnv& env) {
  const RrsRequest request = env.request(0, kPtSlc, 64, 1);
  env.submit(request);
  until_command(env, 0, env.profile.read_confirm, "the array read before the abort");
  env.bench.abort();
  env.wait_idle(2000);
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_ABORTED);
  env.expect((RYG_RRS_STATUS_UNKNOWN(env.status()) & 1) != 0, "die 0 known after an abort");
}

// Die 0 known: a request that completes
void make_known(RrsEnv& env) {
  const RrsRequest request = env.request(0, kPtSlc, 64, 1);
  env.submit(request);
  env.drain();
  env.expect_completion(request, kOk, 1);
  env.expect((RYG_RRS_STATUS_UNKNOWN(env.status()) & 1) == 0, "die 0 unknown after a read");
}

// Release R, then the abort after a delay. A delay of -1 presents R in the
// access cycle of the CMD.ABORT write, so both transfer at one edge, and a
// delay of 0 writes the abort before R is presented
void abort_meets_pick(RrsEnv& env, bool known, int delay, bool calibrate) {
  if (known) make_known(env);
  else make_unknown(env);
  env.write(RYG_RRS_IRQ_STATUS, RYG_RRS_IRQ_ALL);
  env.bench.run(20);

  env.bench.requests.gap_probability = 0.0;
  env.bench.requests.paused = true;
  const RrsRequest request = env.request(0, kPtSlc, 64, 1);
  env.submit(request);
  env.bench.run(4);
  auto watch = watch_abort(env);
  if (delay < 0) {
    env.bench.monitors.push_back([&env]() {
      const ApbOut& out = env.bench.apb.out;
      if (out.psel && !out.penable && out.pwrite && out.paddr == RYG_RRS_CMD)
        env.bench.requests.paused = false;
    });
  } else {
    env.bench.requests.paused = false;
  }
  if (calibrate) {
    env.drain();
    env.bench.monitors.pop_back();
    env.expect_completion(request, kOk, 1);
    const HostRequest* host = host_of(env, request);
    const uint64_t accepted_at = host ? host->accepted : 0;
    std::printf("m4 %s die calibration: released %llu, accepted %+lld, first entry %+lld\n",
                known ? "known" : "unknown", wide(watch->from),
                static_cast<long long>(accepted_at - watch->from),
                static_cast<long long>(watch->first_entry - watch->from));
    return;
  }
  if (delay > 0) env.bench.run(static_cast<uint64_t>(delay));
  env.bench.abort();
  if (delay < 0) env.bench.monitors.pop_back();
  env.bench.requests.paused = false;
  env.wait_idle(2000);
  // Nothing waits after the abort, so the channel stays quiet
  env.bench.run(400);
  env.drain();
  env.bench.monitors.pop_back();

  const HostRequest* host = host_of(env, request);
  const uint64_t accepted_at = host ? host->accepted : 0;
  const std::string where =
      format("%s die, abort %+lld from the acceptance", known ? "known" : "unknown",
             static_cast<long long>(watch->access - accepted_at));
  if (accepted_at != 0 && accepted_at <= watch->access)
    env.expect_completion(request, RYG_RRS_ST_ABORTED);
  else
    env.expect_completion(request, kOk, 1);
  env.expect(completions_of(env, request) == 1,
             format("%s: R completed %d times", where.c_str(), completions_of(env, request)));
  env.expect(watch->irq != 0 && watch->irq - watch->access <= 32,
             format("%s: irq with ABORT_DONE %s after the CMD.ABORT access at cycle %llu",
                    where.c_str(),
                    watch->irq ? format("%llu cycles", wide(watch->irq - watch->access)).c_str()
                               : "never",
                    wide(watch->access)));
  for (const auto& message : watch->stray) env.expect(false, where + ": " + message);
  const uint32_t irq_status = env.read(RYG_RRS_IRQ_STATUS);
  env.expect((irq_status & RYG_RRS_IRQ_ABORT_DONE) != 0,
             format("%s: IRQ_STATUS.ABORT_DONE clear", where.c_str()));
  env.write(RYG_RRS_IRQ_STATUS, RYG_RRS_IRQ_ALL);

  std::printf("m4 %s: accepted %llu, first entry %lld, abort access %llu, flush %llu, "
              "ABORT_DONE irq %llu, R status %d\n",
              where.c_str(), wide(accepted_at),
              watch->first_entry ? static_cast<long long>(watch->first_entry - accepted_at) : -1,
              wide(watch->access), wide(watch->flush), wide(watch->irq),
              env.bench.completion(request.tag) ? env.bench.completion(request.tag)->status : -1);

  // A later request completes
  const RrsRequest after = env.request(0, kPtTlcUpper, 64, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
}

TestRegistration m4("m4_abort_meets_pick", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.tolerate(status_bit(RYG_RRS_ST_ABORTED));
  env.write(RYG_RRS_IRQ_MASK, RYG_RRS_IRQ_ABORT_DONE);
  for (int known = 0; known < 2; ++known) {
    abort_meets_pick(env, known != 0, 0, true);
    // From the same cycle as the acceptance to past the first entry
    for (int delay = -1; delay <= 14; ++delay) abort_meets_pick(env, known != 0, delay, false);
  }
});

}  // namespace
}  // namespace tb::rrs
