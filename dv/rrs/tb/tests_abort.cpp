// ============================================================================
// tests_abort.cpp
// Abort, restore and reset of the sequencer
// ============================================================================

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;

bool last_command(RrsEnv& env, int die, uint8_t byte) {
  const auto& entries = env.bench.phy.entries;
  for (auto entry = entries.rbegin(); entry != entries.rend(); ++entry) {
    if (entry->kind != static_cast<int>(RYG_RRS_PHY_CMD)) continue;
    return entry->target == die && static_cast<uint8_t>(entry->arg) == byte;
  }
  return false;
}

HostRequest* host_of(RrsEnv& env, const RrsRequest& request) {
  for (auto& host : env.bench.tracked)
    if (host.request.tag == request.tag) return &host;
  return nullptr;
}

// After the abort every running request completes ABORTED, the block goes
// idle and the die serves a new request with a different row
void after_abort(RrsEnv& env, const std::vector<RrsRequest>& running, int die) {
  env.wait_idle(2000);
  const uint32_t irq = env.read(RYG_RRS_IRQ_STATUS);
  env.expect((irq & RYG_RRS_IRQ_ABORT_DONE) != 0, "IRQ_STATUS.ABORT_DONE clear after abort");
  env.write(RYG_RRS_IRQ_STATUS, RYG_RRS_IRQ_ALL);
  env.drain();
  for (const auto& request : running) {
    const RrsCompletion* got = env.bench.completion(request.tag);
    env.expect(got != nullptr, format("tag %d has no completion", request.tag));
    if (got && got->status != RYG_RRS_ST_ABORTED && got->status != kOk &&
        got->status != RYG_RRS_ST_UNCORRECTABLE)
      env.expect(false, format("tag %d completed with status %d after abort", request.tag,
                               got->status));
  }
  const RrsRequest after = env.request(die, kPtTlcUpper, 64, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
}

// One soft-enabled request that fails its hard attempt walks every phase
void abort_phase(RrsEnv& env, const std::function<bool(RrsEnv&, HostRequest&)>& phase,
                 const char* name) {
  env.start();
  env.configure(Setup());
  env.bench.tolerate(1u << RYG_RRS_ST_ABORTED);
  env.bench.decoder.latency_min = 150;
  env.bench.decoder.latency_max = 200;
  const RrsRequest request = env.request(0, kPtTlcUpper, 120, 1, true);
  const RrsRequest other = env.request(1, kPtMlcUpper, 120, 2);
  env.submit(request, {false, true});
  env.submit(other, {false, true});
  env.bench.run(40);
  HostRequest* host = host_of(env, request);
  env.run_until([&]() { return host && host->accepted != 0 && phase(env, *host); }, 200000,
                name);
  env.bench.abort();
  env.expect_completion(request, RYG_RRS_ST_ABORTED);
  env.bench.decoder.latency_min = 3;
  env.bench.decoder.latency_max = 24;
  after_abort(env, {request, other}, 0);
}

TestRegistration level_change("abort_level_change", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest&) {
    return last_command(e, 0, e.profile.feature_cmd);
  }, "a level change of die 0");
});

TestRegistration array_read("abort_array_read", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest&) {
    return last_command(e, 0, e.profile.read_cmd);
  }, "an array read template of die 0");
});

TestRegistration sensing("abort_while_sensing", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest&) {
    return e.bench.dies[0].busy() && e.bench.dies[0].last_read() >= 0 &&
           e.bench.cycle > e.bench.dies.reads[static_cast<size_t>(e.bench.dies[0].last_read())]
                               .cycle + 100;
  }, "die 0 sensing");
});

TestRegistration poll("abort_poll", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest&) {
    return last_command(e, 0, e.profile.status_row_cmd);
  }, "a poll of die 0");
});

TestRegistration hard_delivery("abort_hard_delivery", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest& host) {
    return host.verdicts == 0 && e.bench.decoder.delivery_open() &&
           e.bench.phy.in_dout() && e.bench.phy.bursts.back().target == 0;
  }, "the hard delivery of die 0");
});

TestRegistration soft_read("abort_soft_read", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest& host) {
    return host.verdicts == 1 && e.bench.phy.in_dout() && !e.bench.decoder.delivery_open() &&
           e.bench.phy.bursts.back().target == 0 && !e.bench.phy.bursts.back().status &&
           e.bench.phy.burst_beats_sent() > 30;
  }, "a soft read of die 0");
});

TestRegistration soft_delivery("abort_soft_delivery", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest& host) {
    return host.verdicts == 1 && e.bench.decoder.delivery_open() && e.bench.phy.in_dout() &&
           e.bench.phy.bursts.back().target == 0;
  }, "the soft delivery of die 0");
});

TestRegistration awaiting("abort_awaiting_verdict", [](RrsEnv& env) {
  abort_phase(env, [](RrsEnv& e, HostRequest& host) {
    return host.verdicts == 1 && !e.bench.decoder.delivery_open() &&
           e.bench.decoder.verdicts_owed() > 0;
  }, "die 0 awaiting its verdict");
});

TestRegistration abort_idle("abort_idle", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.abort();
  env.expect((env.read(RYG_RRS_IRQ_STATUS) & RYG_RRS_IRQ_ABORT_DONE) != 0,
             "IRQ_STATUS.ABORT_DONE clear after an idle abort");
  const RrsRequest request = env.request(2, kPtSlc, 32, 1);
  env.submit(request);
  env.drain();
  env.expect_completion(request, kOk, 1);
});

// ----------------------------------------------------------------------------
// Restore
// ----------------------------------------------------------------------------
TestRegistration restore("restore_after_abort", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.tolerate(1u << RYG_RRS_ST_ABORTED);
  for (int level = 0; level < 15; ++level) env.set_tracked(0, level, 9 + level);
  std::vector<RrsRequest> sent;
  for (int die = 0; die < 4; ++die) {
    sent.push_back(env.request(die, kPtTlcUpper, 64, 3));
    env.submit(sent.back(), {false, false, true});
  }
  env.run_until([&]() { return env.bench.dies.reads.size() >= 5; }, 100000, "five reads");
  env.bench.abort();
  env.wait_idle(2000);
  env.drain();

  env.restore(100000);
  env.expect(!(env.status() & RYG_RRS_STATUS_RESTORE_FAILED), "STATUS.RESTORE_FAILED set");
  for (int die = 0; die < 4; ++die)
    for (int mode = 0; mode < 3; ++mode)
      for (int level = 0; level < mode_levels(mode); ++level)
        env.expect(env.bench.dies[die].applied_offset(level_index(mode, level)) == 0,
                   format("die %d mode %d level %d left at %d", die, mode, level,
                          env.bench.dies[die].applied_offset(level_index(mode, level))));
  // RESTORE while busy is refused
  const RrsRequest request = env.request(1, kPtSlc, 640, 1);
  env.submit(request);
  env.run_until([&]() { return env.bench.find_request(request.tag) != nullptr; }, 2000,
                "acceptance");
  // A request shows in STATUS.BUSY a few cycles after its acceptance, and a
  // restore written before that waits for it, so the refusal is checked once
  // BUSY is seen
  const uint64_t accepted = env.bench.find_request(request.tag)->accepted;
  env.run_until([&]() { return (env.status() & RYG_RRS_STATUS_BUSY) != 0; }, 64, "STATUS.BUSY");
  const bool refused = env.bench.write(RYG_RRS_CMD, RYG_RRS_CMD_RESTORE);
  const uint32_t busy = env.status();
  env.expect(refused, format("RESTORE written at cycle %llu with STATUS.BUSY set, after the "
                             "request's acceptance at cycle %llu, was accepted, STATUS %08X",
                             static_cast<unsigned long long>(env.bench.cycle),
                             static_cast<unsigned long long>(accepted), busy));
  env.drain();
  env.expect_completion(request, kOk, 1);
});

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
TestRegistration reset_delivery("reset_mid_delivery", [](RrsEnv& env) {
  Setup setup;
  setup.slots = 2;
  env.start(setup);
  env.configure(setup);
  const RrsRequest first = env.request(0, kPtSlc, 300, 1);
  const RrsRequest second = env.request(1, kPtSlc, 300, 1);
  env.submit(first);
  env.submit(second);
  env.run_until([&]() { return env.bench.decoder.delivery_open(); }, 100000, "a delivery");
  env.bench.run(40);
  const uint64_t granted = env.bench.decoder.credits_granted;
  env.reset_block(4);
  env.expect(env.bench.decoder.dropped_at_reset > 0, "the decoder dropped nothing at reset");

  // The tables are back to zero, so the block is configured again
  env.configure(setup);
  const RrsRequest after = env.request(0, kPtTlcUpper, 64, 1);
  env.submit(after);
  env.drain();
  env.expect_completion(after, kOk, 1);
  env.expect(env.bench.decoder.credits_granted >= granted + 2,
             "the decoder did not grant its slots again at link-up");
});

TestRegistration first_cycle("reset_first_cycle_access", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.requests.gap_probability = 0.0;
  env.bench.set_reset(true);
  env.bench.run(5);
  env.bench.set_reset(false);

  // The request waits at the port through reset, and the first cycle out of
  // reset carries it together with the setup phase of an APB read
  const RrsRequest request = env.request(0, kPtSlc, 16, 1);
  env.submit(request);
  while (env.bench.next_cycle_in_reset()) env.bench.tick();
  const uint64_t first = env.bench.cycle;
  bool slverr = false;
  const uint32_t id = env.bench.read(RYG_RRS_ID, &slverr);
  env.expect(id == RYG_RRS_ID_VALUE && !slverr, "ID read in the first cycle after reset failed");
  const HostRequest* host = host_of(env, request);
  env.expect(host != nullptr && host->accepted == first,
             format("request accepted at cycle %llu, reset ended at cycle %llu",
                    static_cast<unsigned long long>(host ? host->accepted : 0),
                    static_cast<unsigned long long>(first)));
  // Tables are zero after reset, so the request completes INVALID
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_INVALID, 0);
});

}  // namespace
}  // namespace tb::rrs
