// ============================================================================
// tests_cover.cpp
// Write bursts held at the outstanding limit
// ============================================================================

#include <vector>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

constexpr int kWritesMax = 8;

// ----------------------------------------------------------------------------
// Eight write bursts outstanding
// ----------------------------------------------------------------------------
// Every job writes a window map of 128 bursts against a fixed response latency.
// The latencies step one cycle at a time across the 16 cycles of a burst near
// the latency at which eight bursts fill, so that the first response arrives
// before, with and after the ninth AW in turn.
TestRegistration writes_outstanding("writes_outstanding", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  AxiMemory& mem = env.bench.mem;
  mem.aw_ready_probability = 1.0;
  mem.w_ready_probability = 1.0;
  env.sb.write(RYG_IRQ_MASK, RYG_IRQ_COMPLETION);

  // Completion interrupt against the responses still due
  bool irq_seen = false;
  int early_posts = 0;
  uint64_t full_cycles = 0;
  env.bench.monitors.push_back([&]() {
    if (mem.writes_outstanding() == kWritesMax) ++full_cycles;
    if (env.bench.irq && !irq_seen && mem.writes_outstanding() != 0) ++early_posts;
    irq_seen = env.bench.irq;
  });

  std::vector<int> latencies;
  for (int latency = 64; latency < 80; ++latency) latencies.push_back(latency);
  latencies.push_back(300);
  int reached = 0;
  for (int latency : latencies) {
    mem.b_latency_min = latency;
    mem.b_latency_max = latency;
    mem.max_writes_outstanding = 0;
    full_cycles = 0;

    ryg::Descriptor desc = env.descriptor();
    desc.levels = 8;
    desc.step = 16;
    desc.start = -64;
    desc.page_beats = 600;
    desc.window = true;
    desc.window_start = 300;
    desc.read_records = true;
    desc.hist_dump = true;
    env.run(desc);

    std::printf("B latency %d: %d writes outstanding at most, %llu cycles at %d\n", latency,
                mem.max_writes_outstanding, static_cast<unsigned long long>(full_cycles),
                kWritesMax);
    env.expect(mem.max_writes_outstanding <= kWritesMax,
               format("B latency %d: %d writes outstanding", latency, mem.max_writes_outstanding));
    if (mem.max_writes_outstanding == kWritesMax) ++reached;
    env.sb.write(RYG_IRQ_STATUS, RYG_IRQ_COMPLETION);
    env.bench.run(4);
  }
  env.bench.monitors.clear();

  env.expect(mem.max_writes_outstanding == kWritesMax,
             format("B latency 300: %d writes outstanding, expected %d", mem.max_writes_outstanding,
                    kWritesMax));
  env.expect(early_posts == 0, format("%d completions posted with write responses due",
                                      early_posts));
  std::printf("%d of %zu latencies reached %d writes outstanding\n", reached, latencies.size(),
              kWritesMax);
});

}  // namespace
}  // namespace tb
