// ============================================================================
// tests_channel.cpp
// Cell modes, lengths, dies and resource limits
// ============================================================================

#include <algorithm>

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;

int reads_of(RrsEnv& env, int die, uint32_t row) {
  int count = 0;
  for (const auto& read : env.bench.dies.reads) count += read.target == die && read.row == row;
  return count;
}

// ----------------------------------------------------------------------------
// Cell modes with four levels a feature
// ----------------------------------------------------------------------------
TestRegistration modes("cell_modes_multi_level_feature", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.profile = "rrs_vendor_q";
  setup.tables.modes = 0xF;
  setup.restore_modes = 0xF;
  env.configure(setup);
  for (int level = 0; level < 15; ++level) env.set_tracked(4, level, (level % 5) - 2);

  std::vector<RrsRequest> sent;
  for (int type = kPtSlc; type <= kPtQlc3; ++type) {
    RrsRequest request = env.request(type % 4, type, 64, 2);
    request.group = 4;
    sent.push_back(request);
    env.submit(request, {false, true});
  }
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk, 2);

  // Levels outside a page's mask but in its feature are written too, so each
  // read finds every level of its feature at the tracked plus retry offset
  for (const auto& read : env.bench.dies.reads) {
    if (read.mode < 0) continue;
    for (int level = 0; level < mode_levels(read.mode); ++level) {
      if (!((read.level_mask >> level) & 1)) continue;
      const int offset = read.offsets[static_cast<size_t>(level_index(read.mode, level))];
      env.expect(offset >= env.profile.min_offset && offset <= env.profile.max_offset,
                 format("mode %d level %d read at %d, outside the range", read.mode, level,
                        offset));
    }
  }
});

// ----------------------------------------------------------------------------
// Offsets at their clamps, soft shift beyond them
// ----------------------------------------------------------------------------
TestRegistration clamps("offsets_at_clamps", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.soft_step = 4;
  env.configure(setup);
  env.set_tracked(5, 1, 60);
  env.set_tracked(5, 5, -60);
  env.set_retry(1, 1, 20);
  env.set_retry(1, 5, -20);

  // Step 1 clamps both levels of the TLC middle page, and the soft centre is
  // clamped 12 codes inside the range
  RrsRequest request = env.request(2, kPtTlcMiddle, 40, 2, true);
  request.group = 5;
  env.submit(request, {false, false, false});
  env.drain();
  env.expect_completion(request, RYG_RRS_ST_UNCORRECTABLE, 2);
  std::vector<int> high;
  std::vector<int> low;
  for (const auto& read : env.bench.dies.reads)
    if (read.target == 2 && read.row == request.row) {
      high.push_back(read.offsets[static_cast<size_t>(level_index(2, 1))]);
      low.push_back(read.offsets[static_cast<size_t>(level_index(2, 5))]);
    }
  env.expect(high.size() == 9, format("%zu reads, expected 9", high.size()));
  if (high.size() != 9) return;
  env.expect(high[0] == 60 && low[0] == -60, "step 0 read not at the tracked offsets");
  env.expect(high[1] == env.profile.max_offset && low[1] == env.profile.min_offset,
             format("step 1 read at %d and %d, expected the clamps", high[1], low[1]));
  const int step = setup.soft_step;
  for (int position = 0; position < 7; ++position) {
    const int k = kSoftOrder[static_cast<size_t>(position)];
    const int top = env.profile.max_offset - 3 * step + (k - 3) * step;
    const int bottom = env.profile.min_offset + 3 * step + (k - 3) * step;
    env.expect(high[static_cast<size_t>(2 + position)] == top &&
                   low[static_cast<size_t>(2 + position)] == bottom,
               format("soft read %d at %d and %d, expected %d and %d", k,
                      high[static_cast<size_t>(2 + position)],
                      low[static_cast<size_t>(2 + position)], top, bottom));
  }
});

TestRegistration soft_range("soft_range_narrow_level", [](RrsEnv& env) {
  env.start();
  Setup setup;
  setup.soft_step = 5;
  // TLC level 2 spans 20 codes, narrower than six steps of 5
  setup.tables.ranges[level_index(2, 2)] = {-10, 10};
  env.configure(setup);
  const RrsRequest request = env.request(0, kPtTlcUpper, 32, 1, true);
  env.submit(request, {false});
  env.drain();
  const RrsCompletion* got = env.expect_completion(request, RYG_RRS_ST_SOFT_RANGE, 1);
  if (got) env.expect(!got->soft_started, "soft attempt started");
});

// ----------------------------------------------------------------------------
// Codeword lengths
// ----------------------------------------------------------------------------
TestRegistration length_one("codeword_1_beat", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  RrsRequest hard = env.request(0, kPtSlc, 1, 2);
  RrsRequest soft = env.request(1, kPtMlcUpper, 1, 1, true);
  env.submit(hard, {false, true});
  env.submit(soft, {false, true});
  env.drain();
  env.expect_completion(hard, kOk, 2);
  env.expect_completion(soft, kOk, 1);
});

TestRegistration length_max("codeword_640_beats", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  RrsRequest hard = env.request(2, kPtTlcLower, 640, 2);
  RrsRequest soft = env.request(3, kPtTlcUpper, 640, 1, true);
  soft.column = 8 * (2560 - 640);
  env.submit(hard, {false, true});
  env.submit(soft, {false, false});
  env.drain();
  env.expect_completion(hard, kOk, 2);
  env.expect_completion(soft, RYG_RRS_ST_UNCORRECTABLE, 1);
});

// ----------------------------------------------------------------------------
// Dies
// ----------------------------------------------------------------------------
TestRegistration interleave("four_dies_interleaved", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.requests.gap_probability = 0.0;
  std::vector<RrsRequest> sent;
  for (int round = 0; round < 3; ++round)
    for (int die = 0; die < 4; ++die) {
      sent.push_back(env.request(die, kPtSlc + (round + die) % 6, 160, 2));
      env.submit(sent.back(), {round == 1, true});
    }
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk);

  // Some die must sense while another transfers
  bool overlap = false;
  for (size_t index = 1; index < env.bench.dies.reads.size() && !overlap; ++index) {
    const ReadEvent& read = env.bench.dies.reads[index];
    for (const auto& burst : env.bench.phy.bursts)
      if (!burst.status && burst.target != read.target && burst.first_cycle > read.cycle &&
          burst.first_cycle < read.cycle + static_cast<uint64_t>(env.profile.t_read))
        overlap = true;
  }
  env.expect(overlap, "no data-out ran while another die sensed");
});

TestRegistration back_to_back("back_to_back_one_die", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.requests.gap_probability = 0.0;
  std::vector<RrsRequest> sent;
  for (int index = 0; index < 6; ++index) {
    sent.push_back(env.request(1, kPtTlcLower + index % 3, 64, 2));
    env.submit(sent.back(), {index % 2 == 0, true});
  }
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk);

  // First attempts start in acceptance order
  std::vector<uint32_t> order;
  for (const auto& read : env.bench.dies.reads)
    if (read.target == 1 && std::find(order.begin(), order.end(), read.row) == order.end())
      order.push_back(read.row);
  for (size_t index = 0; index < order.size() && index < sent.size(); ++index)
    env.expect(order[index] == sent[index].row, "first reads out of acceptance order");
});

// ----------------------------------------------------------------------------
// Resource limits
// ----------------------------------------------------------------------------
TestRegistration contexts_full("contexts_full", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.requests.gap_probability = 0.0;
  env.bench.completions.stalled = true;
  std::vector<RrsRequest> sent;
  for (int index = 0; index < 12; ++index) {
    sent.push_back(env.request(index % 4, kPtSlc, 16, 1));
    env.submit(sent.back());
  }
  // Eight contexts fill and stay held while the host takes no completion
  env.bench.run(6000);
  env.expect(env.bench.requests.queue.size() == 4,
             format("%zu requests left unaccepted, expected 4",
                    env.bench.requests.queue.size()));
  env.expect(!env.bench.req_ready, "req_ready high with every context held");
  env.bench.completions.stalled = false;
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk, 1);
});

TestRegistration no_credit("no_credit", [](RrsEnv& env) {
  Setup setup;
  setup.slots = 1;
  env.start(setup);
  env.configure(setup);
  // The only slot stays taken for a long time, so other dies wait holding
  // their page registers
  std::vector<RrsRequest> sent;
  for (int die = 0; die < 4; ++die) {
    sent.push_back(env.request(die, kPtSlc, 48, 1));
    env.submit(sent.back());
  }
  env.bench.decoder.latency_min = 3000;
  env.bench.decoder.latency_max = 3000;
  env.run_until([&]() { return env.bench.decoder.deliveries.size() == 1; }, 20000,
                "the first delivery");
  env.bench.run(2000);
  env.expect(env.bench.decoder.deliveries.size() == 1,
             format("%zu deliveries with one slot held", env.bench.decoder.deliveries.size()));
  env.expect(env.bench.dies.reads.size() == 4, "the other dies were not read ahead");
  env.bench.decoder.latency_min = 3;
  env.bench.decoder.latency_max = 20;
  env.drain();
  for (const auto& request : sent) env.expect_completion(request, kOk, 1);
  env.expect(env.bench.dies.reads.size() == 4, "a die was read twice");
});

// Three dies fail their hard attempt together, and only two soft buffers exist
TestRegistration buffers("soft_buffers_taken", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  env.bench.requests.gap_probability = 0.0;
  std::vector<RrsRequest> sent;
  for (int die = 0; die < 3; ++die) {
    sent.push_back(env.request(die, kPtMlcLower, 96, 1, true));
    env.submit(sent.back(), {false, die != 1});
  }
  uint32_t most = 0;
  const bool done = env.bench.run_until(
      [&]() {
        if (env.bench.cycle % 64 == 0 && !env.bench.in_reset()) {
          const uint32_t value = env.status();
          most = std::max(most, RYG_RRS_STATUS_BUFFERS(value));
        }
        return env.bench.all_done() && env.bench.decoder.idle();
      },
      400000);
  env.expect(done, "requests did not drain");
  env.expect_completion(sent[0], kOk, 1);
  env.expect_completion(sent[1], RYG_RRS_ST_UNCORRECTABLE, 1);
  env.expect_completion(sent[2], kOk, 1);
  env.expect(most <= 3, "STATUS.BUFFERS out of range");
});

// ----------------------------------------------------------------------------
// Table writes during requests
// ----------------------------------------------------------------------------
TestRegistration table_writes("table_writes_during_requests", [](RrsEnv& env) {
  env.start();
  env.configure(Setup());
  std::vector<RrsRequest> sent;
  for (int index = 0; index < 8; ++index) {
    RrsRequest request = env.request(index % 4, kPtTlcLower + index % 3, 64, 3, index % 2 == 1);
    request.group = index % 4;
    sent.push_back(request);
    env.submit(request, {false, false, index % 3 == 0, true});
  }
  // TRACKED, RETRY, HISTORY and LLR tables change under running requests,
  // and the locked tables refuse writes while busy
  bool refused = false;
  for (int round = 0; round < 40 && !env.bench.all_done(); ++round) {
    env.set_tracked(round % 4, round % 15, static_cast<int>(env.rng.range(-20, 20)));
    env.set_retry(1 + round % 3, round % 15, static_cast<int>(env.rng.range(-20, 20)));
    env.write(RYG_RRS_HISTORY(round % 4), static_cast<uint32_t>(round % 8));
    env.write(RYG_RRS_LLR_TABLE(round % 4, round % 8),
              RYG_RRS_LLR_VALUE(env.rng.range(-4000, 4000)));
    refused = env.bench.write(RYG_RRS_PAGE_TYPE(kPtSlc),
                              RYG_RRS_PT_MODE(0) | RYG_RRS_PT_LEVEL_MASK(1)) ||
              refused;
    env.bench.run(static_cast<uint64_t>(env.rng.range(20, 300)));
  }
  env.expect(refused, "PAGE_TYPE write accepted while busy");
  env.drain();
  for (const auto& request : sent)
    env.expect(env.bench.completion(request.tag) != nullptr, "request without completion");
});

}  // namespace
}  // namespace tb::rrs
