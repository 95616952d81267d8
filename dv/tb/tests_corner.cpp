// ============================================================================
// tests_corner.cpp
// Erased blocks, odd cells, offset limits, queues and readback
// ============================================================================

#include <algorithm>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

void set_population(TestEnv& env, int mode, const Population& population) {
  for (int target = 0; target < kTargets; ++target)
    env.bench.dies[target].set_population(mode, population);
}

Population noiseless(int mode) {
  Population population = Population::standard(mode);
  population.read_noise_mv = 0.0;
  return population;
}

// ----------------------------------------------------------------------------
// Erased block, every cell in one bin
// ----------------------------------------------------------------------------
void erased(TestEnv& env, uint32_t order) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  set_population(env, RYG_MODE_SLC, Population::erased(RYG_MODE_SLC));

  ryg::Descriptor desc = env.descriptor();
  desc.order = order;
  desc.start = order == ryg::ORDER_ASCENDING ? -128 : 127;
  desc.levels = 256;
  desc.pages = 2;
  desc.page_beats = 2560;
  desc.read_records = true;
  desc.hist_dump = true;
  const JobReport report = env.run(desc);

  // Both orders bin every cell at the lowest visited offset
  const uint32_t cells = 2 * 2560 * 64;
  env.expect(report.readback_done && report.readback.a[0] == cells,
             format("bin -128 holds %u cells, expected all %u", report.readback.a[0], cells));
  env.sb.check_equal("CNT_STALL", env.sb.read(RYG_CNT_STALL), 0);
}

TestRegistration erased_ascending("erased_ascending", [](TestEnv& env) {
  erased(env, ryg::ORDER_ASCENDING);
});
TestRegistration erased_descending("erased_descending", [](TestEnv& env) {
  erased(env, ryg::ORDER_DESCENDING);
});

// ----------------------------------------------------------------------------
// Non-monotonic cells
// ----------------------------------------------------------------------------
void non_monotonic(TestEnv& env, uint32_t order) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  set_population(env, RYG_MODE_SLC, noiseless(RYG_MODE_SLC));

  ryg::Descriptor desc = env.descriptor();
  desc.order = order;
  desc.levels = 64;
  desc.step = 2;
  desc.start = order == ryg::ORDER_ASCENDING ? -64 : 62;
  desc.repeat = 2;
  desc.pages = 2;
  desc.page_beats = 600;
  desc.window = true;
  desc.window_start = 200;
  desc.read_records = true;
  desc.hist_dump = true;

  // Single runs with noise at either end, and two separate runs, spread over
  // the page and the window
  Die& die = env.bench.dies[0];
  for (uint32_t page = 0; page < desc.pages; ++page) {
    const uint32_t row = desc.page_row(page);
    die.set_sense_level(level_index(RYG_MODE_SLC, 0));
    for (uint32_t cell = 0; cell < 600 * 64; cell += 97) {
      CellScript script;
      const int low = static_cast<int>(env.rng.range(-60, 20)) & ~1;
      const int high = low + static_cast<int>(env.rng.range(2, 30));
      switch (cell % 4) {
        case 0:
          script.runs = {{low, high}};
          script.flicker = {low, high};
          break;
        case 1:
          script.runs = {{low, high}};
          script.flicker = {high + 2};
          break;
        case 2:
          script.runs = {{low, low + 4}, {high + 6, high + 20}};
          break;
        default:
          script.runs = {{low - 10, low - 4}, {low + 2, 62}};
          script.flicker = {low - 4, low + 2};
          break;
      }
      die.script_cell(row, cell, script);
    }
  }
  env.run(desc);
}

TestRegistration non_monotonic_ascending("non_monotonic_ascending", [](TestEnv& env) {
  non_monotonic(env, ryg::ORDER_ASCENDING);
});
TestRegistration non_monotonic_descending("non_monotonic_descending", [](TestEnv& env) {
  non_monotonic(env, ryg::ORDER_DESCENDING);
});

// ----------------------------------------------------------------------------
// Ascending and descending sweeps of one noiseless page agree
// ----------------------------------------------------------------------------
TestRegistration orders_agree("orders_agree", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  set_population(env, RYG_MODE_SLC, noiseless(RYG_MODE_SLC));

  ryg::Descriptor up = env.descriptor();
  up.levels = 128;
  up.step = 2;
  up.start = -128;
  up.page_beats = 2560;
  up.hist_dump = true;
  ryg::Descriptor down = up;
  down.job_id = env.next_job_id++;
  down.result_base = env.result_area(down.job_id);
  down.order = ryg::ORDER_DESCENDING;
  down.start = up.start + 2 * 127;

  const JobReport first = env.run(up);
  const JobReport second = env.run(down);
  env.expect(first.readback_done && second.readback_done, "both sets read back");
  size_t differ = 0;
  for (int bin = 0; bin < 256; ++bin) differ += first.readback.a[bin] != second.readback.a[bin];
  differ += first.readback.above_a != second.readback.above_a;
  env.expect(differ == 0, format("%zu bins differ between the orders", differ));
});

// ----------------------------------------------------------------------------
// Offsets at the signed limits
// ----------------------------------------------------------------------------
void expect_quiet_invalid(TestEnv& env, ryg::Descriptor desc, const char* what) {
  const size_t entries = env.bench.phy.entries.size();
  const size_t writes = env.bench.mem.write_log.size();
  const uint64_t reads = env.bench.mem.read_bursts;
  env.sb.push(desc);
  const JobReport report = env.sb.finish();
  env.expect(RYG_COMP_STATUS(report.comp_lo) == RYG_STATUS_INVALID_DESCRIPTOR,
             format("%s: not rejected", what));
  env.expect(env.bench.phy.entries.size() == entries && env.bench.mem.write_log.size() == writes &&
                 env.bench.mem.read_bursts == reads,
             format("%s: PHY or AXI activity for a rejected descriptor", what));
}

TestRegistration offset_limits("offset_limits", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  // Sweeps that touch -128 and +127
  ryg::Descriptor desc = env.descriptor();
  desc.page_beats = 512;
  desc.read_records = true;
  desc.start = -128;
  desc.step = 127;
  desc.levels = 3;
  env.run(desc);

  desc = env.descriptor();
  desc.page_beats = 512;
  desc.read_records = true;
  desc.order = ryg::ORDER_DESCENDING;
  desc.start = 127;
  desc.step = 255;
  desc.levels = 2;
  env.run(desc);

  desc = env.descriptor();
  desc.page_beats = 512;
  desc.start = -128;
  desc.step = 255;
  desc.levels = 2;
  env.run(desc);

  // Steps that overshoot, some of which wrap in 8 bits
  struct Overshoot {
    uint32_t order;
    int start;
    uint32_t step;
    uint32_t levels;
    const char* what;
  };
  const Overshoot overshoots[] = {
      {ryg::ORDER_ASCENDING, 100, 10, 4, "ascending past +127"},
      {ryg::ORDER_ASCENDING, -128, 255, 3, "ascending 8-bit wrap"},
      {ryg::ORDER_ASCENDING, 127, 1, 2, "ascending from +127"},
      {ryg::ORDER_DESCENDING, -120, 5, 3, "descending past -128"},
      {ryg::ORDER_DESCENDING, 127, 255, 3, "descending 8-bit wrap"},
      {ryg::ORDER_DESCENDING, -128, 1, 2, "descending from -128"},
      {ryg::ORDER_ASCENDING, -128, 1, 257, "257 levels"},
  };
  for (const Overshoot& overshoot : overshoots) {
    desc = env.descriptor();
    desc.page_beats = 512;
    desc.order = overshoot.order;
    desc.start = overshoot.start;
    desc.step = overshoot.step;
    desc.levels = overshoot.levels;
    expect_quiet_invalid(env, desc, overshoot.what);
  }

  // The vendor's own limits
  env.configure("vendor_b", RYG_MODE_SLC);
  desc = env.descriptor();
  desc.page_beats = 512;
  desc.start = -63;
  desc.levels = 127;
  env.run(desc);
  desc = env.descriptor();
  desc.page_beats = 512;
  desc.start = -63;
  desc.levels = 128;
  expect_quiet_invalid(env, desc, "past the vendor maximum");
  desc = env.descriptor();
  desc.page_beats = 512;
  desc.order = ryg::ORDER_DESCENDING;
  desc.start = 0;
  desc.step = 16;
  desc.levels = 5;
  expect_quiet_invalid(env, desc, "past the vendor minimum");
});

// ----------------------------------------------------------------------------
// Window over pages where cells conduct on one page and not the next
// ----------------------------------------------------------------------------
TestRegistration window_pages("window_pages", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  ryg::Descriptor desc = env.descriptor();
  desc.pages = 3;
  desc.row_stride = 0x101;
  desc.page_beats = 2324;
  desc.levels = 32;
  desc.step = 8;
  desc.start = -128;
  desc.repeat = 2;
  desc.window = true;
  desc.window_start = 2324 - 256;
  desc.read_records = true;
  desc.hist_dump = true;

  // Window cells alternate between always conducting and never conducting
  // from one page to the next
  Die& die = env.bench.dies[0];
  die.set_sense_level(level_index(RYG_MODE_SLC, 0));
  for (uint32_t page = 0; page < desc.pages; ++page) {
    for (uint32_t cell = 0; cell < 256 * 64; cell += 3) {
      CellScript script;
      if ((page + cell) % 2 == 0) script.runs = {{-128, 127}};
      die.script_cell(desc.page_row(page), desc.window_start * 64 + cell, script);
    }
  }
  env.run(desc);
});

// ----------------------------------------------------------------------------
// Back-to-back jobs, the second from the first one's last code
// ----------------------------------------------------------------------------
TestRegistration back_to_back("back_to_back", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  ryg::Descriptor first = env.descriptor();
  first.start = -40;
  first.step = 4;
  first.levels = 10;
  first.repeat = 2;
  first.page_beats = 1024;
  first.read_records = true;
  ryg::Descriptor second = env.descriptor();
  second.start = first.start + 4 * 9;
  second.step = 3;
  second.levels = 12;
  second.page_beats = 1024;
  second.read_records = true;
  ryg::Descriptor third = env.descriptor();
  third.order = ryg::ORDER_DESCENDING;
  third.start = second.start + 3 * 11;
  third.step = 5;
  third.levels = 8;
  third.page_beats = 1024;
  third.read_records = true;
  third.hist_dump = true;

  env.sb.push(first);
  env.sb.push(second);
  env.sb.push(third);
  JobOptions options;
  options.readback = false;
  env.sb.finish(options);
  env.sb.finish(options);
  env.sb.finish();
});

// ----------------------------------------------------------------------------
// One level, one read
// ----------------------------------------------------------------------------
TestRegistration one_read("one_read", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);
  for (int start : {0, -128, 127, 37}) {
    ryg::Descriptor desc = env.descriptor();
    desc.start = start;
    desc.levels = 1;
    desc.page_beats = static_cast<uint32_t>(env.rng.range(1, 2560));
    desc.read_records = true;
    desc.hist_dump = true;
    env.run(desc);
  }
});

// ----------------------------------------------------------------------------
// Host readback of the filling set
// ----------------------------------------------------------------------------
TestRegistration readback_during_sweep("readback_during_sweep", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  ryg::Descriptor desc = env.descriptor();
  desc.levels = 128;
  desc.step = 2;
  desc.start = -128;
  desc.page_beats = 2560;
  desc.hist_dump = true;
  const int set = env.sb.model().next_set();
  env.sb.push(desc);

  // Wait for the first beat, so that the clear has been done
  env.bench.run_until([&]() { return !env.bench.phy.bursts.empty(); }, 100000);
  std::vector<int> bins;
  for (int bin = 20; bin < 236; bin += 9) bins.push_back(bin);
  std::vector<uint32_t> highest(bins.size() + 1, 0);
  size_t reads = 0;
  while (!(env.status() & RYG_STATUS_COMP_VALID)) {
    for (size_t k = 0; k <= bins.size(); ++k) {
      const uint32_t value = k < bins.size() ? env.sb.read(RYG_HIST(set, 0, bins[k]))
                                             : env.sb.read(RYG_ABOVE(set, 0));
      if (value < highest[k])
        env.sb.fail(format("bin read %u after %u during the sweep", value, highest[k]));
      highest[k] = std::max(highest[k], value);
      ++reads;
    }
  }
  const JobReport report = env.sb.finish();
  for (size_t k = 0; k < bins.size(); ++k)
    env.expect(highest[k] <= report.readback.a[bins[k]],
               format("bin %d read %u during the sweep, final %u", bins[k] - 128, highest[k],
                      report.readback.a[bins[k]]));
  env.expect(highest.back() <= report.readback.above_a, "above-range count beyond its final value");
  std::printf("%zu bin reads during the sweep\n", reads);
});

// ----------------------------------------------------------------------------
// Bisecting jobs behind histogram jobs and with both sets held
// ----------------------------------------------------------------------------
ryg::Descriptor bisecting(TestEnv& env, uint32_t target_cells, int start, uint32_t step,
                          uint32_t repeat) {
  ryg::Descriptor desc = env.descriptor();
  desc.order = ryg::ORDER_BISECTING;
  desc.start = start;
  desc.step = step;
  desc.levels = 1;
  desc.repeat = repeat;
  desc.pages = 2;
  desc.page_beats = 1024;
  desc.bisect_target = target_cells;
  desc.read_records = true;
  return desc;
}

TestRegistration bisect_queued("bisect_queued", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  // Histogram job held, bisecting job queued behind it
  ryg::Descriptor hist = env.descriptor();
  hist.levels = 64;
  hist.step = 4;
  hist.page_beats = 2048;
  hist.hold = true;
  hist.hist_dump = true;
  ryg::Descriptor search = bisecting(env, 1024 * 64 / 2, 0, 64, 1);
  env.sb.push(hist);
  env.sb.push(search);
  env.sb.finish();
  env.sb.finish();

  // A second held set, then bisecting jobs with both sets HELD
  ryg::Descriptor other = env.descriptor();
  other.levels = 16;
  other.step = 16;
  other.page_beats = 512;
  other.hold = true;
  env.run(other);
  const uint32_t state = env.status();
  env.expect(RYG_STATUS_SET_STATE(state, 0) == RYG_SET_HELD &&
                 RYG_STATUS_SET_STATE(state, 1) == RYG_SET_HELD,
             format("set states %u and %u, expected both HELD", RYG_STATUS_SET_STATE(state, 0),
                    RYG_STATUS_SET_STATE(state, 1)));
  env.run(bisecting(env, 1024 * 64 / 4, -20, 100, 2));
  env.run(bisecting(env, 1024 * 64 + 1, 10, 37, 1));
  env.run(bisecting(env, 0, 127, 200, 3));

  env.sb.release_set(0);
  env.sb.release_set(1);
  const uint32_t after = env.status();
  env.expect(RYG_STATUS_SET_STATE(after, 0) == RYG_SET_FREE &&
                 RYG_STATUS_SET_STATE(after, 1) == RYG_SET_FREE,
             "sets not FREE after their release");
});

// ----------------------------------------------------------------------------
// A histogram job waits while both sets are HELD
// ----------------------------------------------------------------------------
TestRegistration set_wait("set_wait", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  for (int set = 0; set < 2; ++set) {
    ryg::Descriptor held = env.descriptor();
    held.levels = 16;
    held.step = 16;
    held.page_beats = 512;
    held.hold = true;
    env.run(held);
  }

  ryg::Descriptor waiting = env.descriptor();
  waiting.levels = 32;
  waiting.step = 8;
  waiting.page_beats = 1024;
  waiting.hist_dump = true;
  env.sb.push(waiting);
  const size_t bursts = env.bench.phy.bursts.size();
  env.bench.run(5000);
  const uint32_t state = env.status();
  env.expect(env.bench.phy.bursts.size() == bursts, "a DOUT while no set was FREE");
  env.expect((state & RYG_STATUS_ENGINE_BUSY) && (state & RYG_STATUS_JOB_ACTIVE),
             format("STATUS %08x while the job waits for a set", state));

  // Releasing set 1 lets it run on that set
  env.sb.release_set(1);
  const JobReport report = env.sb.finish();
  env.sb.check_equal("set of the waiting job", RYG_COMP_SET_INDEX(report.comp_lo), 1);
  env.sb.release_set(0);
});

}  // namespace
}  // namespace tb
