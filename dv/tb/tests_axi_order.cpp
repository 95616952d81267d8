// ============================================================================
// tests_axi_order.cpp
// Result writes to slaves that order the write channels
// ============================================================================

#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

constexpr int kSegments = 4;
constexpr int kJobsPerSegment = 6;
constexpr uint64_t kJobBudget = 150000;
constexpr uint64_t kJobLimit = 2000000;
constexpr uint64_t kRunLimit = 12000000;

// A master that waits for a ready the slave holds back presents nothing more,
// so its write channels stop for good. Legal waits here last tens of cycles.
constexpr uint64_t kWriteHang = 20000;

const char* const kVendors[] = {"vendor_a", "vendor_b", "vendor_c"};

const char* rule_name(AwReadyRule aw, WReadyRule w) {
  const bool w_waits = w == WReadyRule::kAfterAwValid;
  switch (aw) {
    case AwReadyRule::kAfterWValid:
      return w_waits ? "AWREADY after WVALID, WREADY after AWVALID" : "AWREADY after WVALID";
    case AwReadyRule::kAfterWLast:
      return w_waits ? "AWREADY after the last W beat, WREADY after AWVALID"
                     : "AWREADY after the last W beat";
    default:
      return w_waits ? "WREADY after AWVALID" : "no channel order";
  }
}

// ----------------------------------------------------------------------------
// Jobs with results
// ----------------------------------------------------------------------------
uint64_t estimate(const ryg::Descriptor& desc) {
  const uint64_t slots = desc.order == ryg::ORDER_BISECTING ? ryg::kBisectSlots : desc.levels;
  uint64_t per_page = slots * desc.repeat * (desc.page_beats + 120);
  if (desc.window) per_page += 2 * ryg::kMaxPageBeats;
  return desc.pages * per_page + 3000;
}

ryg::Descriptor draw_job(TestEnv& env) {
  Rng& rng = env.rng;
  const int low = env.profile.min_offset;
  const int high = env.profile.max_offset;
  ryg::Descriptor desc = env.descriptor();
  desc.level = static_cast<uint32_t>(rng.range(0, mode_levels(env.mode) - 1));
  const int order_pick = static_cast<int>(rng.range(0, 99));
  desc.order = order_pick < 45   ? ryg::ORDER_ASCENDING
               : order_pick < 85 ? ryg::ORDER_DESCENDING
                                 : ryg::ORDER_BISECTING;
  desc.row = static_cast<uint32_t>(rng.range(0, 0xFFFFFF));
  desc.row_stride = static_cast<uint32_t>(rng.range(1, 8));

  // Page length, short and odd ones included
  switch (rng.range(0, 4)) {
    case 0: desc.page_beats = static_cast<uint32_t>(rng.range(1, 15)); break;
    case 1: desc.page_beats = static_cast<uint32_t>(rng.range(16, 255)); break;
    case 2: desc.page_beats = 2324; break;
    case 3: desc.page_beats = 2560; break;
    default: desc.page_beats = static_cast<uint32_t>(rng.range(256, 2559)); break;
  }
  desc.pages = static_cast<uint32_t>(rng.range(1, 3));
  desc.repeat = static_cast<uint32_t>(rng.chance(0.7) ? 1 : rng.range(2, 3));

  // Offsets inside the vendor's range
  desc.step = static_cast<uint32_t>(rng.chance(0.5) ? rng.range(1, 8) : rng.range(9, 64));
  const int step = static_cast<int>(desc.step);
  desc.levels = static_cast<uint32_t>(rng.range(1, std::min(256, (high - low) / step + 1)));
  const int reach = static_cast<int>(desc.levels - 1) * step;
  if (desc.order == ryg::ORDER_DESCENDING)
    desc.start = static_cast<int>(rng.range(low + reach, high));
  else
    desc.start = static_cast<int>(rng.range(low, high - reach));

  // Results
  if (desc.order == ryg::ORDER_BISECTING) {
    desc.start = static_cast<int>(rng.range(low, high));
    desc.bisect_target = static_cast<uint32_t>(rng.range(0, 64 * desc.page_beats));
    desc.read_records = true;
  } else {
    desc.read_records = rng.chance(0.7);
    desc.hist_dump = rng.chance(0.7);
    desc.classify = rng.chance(0.4);
    desc.llr = desc.classify && rng.chance(0.8);
    if (desc.page_beats >= 256 && rng.chance(0.5)) {
      desc.window = true;
      desc.window_start = static_cast<uint32_t>(rng.range(0, desc.page_beats - 256));
    }
    if (!desc.read_records && !desc.hist_dump && !desc.window && !desc.llr)
      desc.hist_dump = true;
  }
  desc.valley_width = static_cast<uint32_t>(rng.range(0, 3));
  desc.soft_step = static_cast<uint32_t>(rng.range(0, 16));

  // Shorter jobs keep the run inside its budget
  while (estimate(desc) > kJobBudget) {
    if (desc.pages > 1) {
      --desc.pages;
    } else if (desc.repeat > 1) {
      --desc.repeat;
    } else if (desc.levels > 1) {
      desc.levels = std::max(1u, desc.levels / 2);
    } else {
      break;
    }
  }
  return desc;
}

// ----------------------------------------------------------------------------
// Slave behaviour of one job
// ----------------------------------------------------------------------------
void shape_traffic(TestEnv& env, AwReadyRule aw, WReadyRule w) {
  static const double kReady[] = {1.0, 0.8, 0.5, 0.2};
  AxiMemory& mem = env.bench.mem;
  mem.aw_ready_rule = aw;
  mem.w_ready_rule = w;
  mem.aw_ready_probability = kReady[env.rng.range(0, 3)];
  mem.w_ready_probability = kReady[env.rng.range(0, 3)];
  switch (env.rng.range(0, 2)) {
    case 0: mem.b_latency_min = mem.b_latency_max = 1; break;
    case 1: mem.b_latency_min = 1; mem.b_latency_max = 12; break;
    default: mem.b_latency_min = 20; mem.b_latency_max = 80; break;
  }
  env.bench.phy.dout_latency = static_cast<int>(env.rng.range(1, 4));
  std::printf("slave: %s, aw %.1f w %.1f, b latency %d-%d\n", rule_name(aw, w),
              mem.aw_ready_probability, mem.w_ready_probability, mem.b_latency_min,
              mem.b_latency_max);
}

void watch_write_channels(TestEnv& env) {
  Bench& bench = env.bench;
  bench.watchdog_cycle = bench.cycle + kRunLimit;
  bench.monitors.push_back([&bench]() {
    if (bench.mem.write_wait_cycles() < kWriteHang) return;
    throw TestAbort(format("AXI write channels stalled for %llu cycles with AWVALID %d and "
                           "WVALID %d, under %s",
                           static_cast<unsigned long long>(bench.mem.write_wait_cycles()),
                           bench.mem.aw_presented(), bench.mem.w_presented(),
                           rule_name(bench.mem.aw_ready_rule, bench.mem.w_ready_rule)));
  });
}

// ----------------------------------------------------------------------------
// Random jobs, one slave behaviour per job, in segments of one vendor and mode
// ----------------------------------------------------------------------------
// Jobs are pushed one at a time or in pairs, so a new behaviour can meet the
// last writes of the job before.
void write_order_stream(TestEnv& env, bool w_waits) {
  env.start();
  watch_write_channels(env);
  int jobs = 0;
  std::map<std::string, uint64_t> bursts_by_rule;

  for (int segment = 0; segment < kSegments; ++segment) {
    const char* vendor = kVendors[env.rng.range(0, 2)];
    const int mode = segment % 4;
    env.configure(vendor, mode);
    std::printf("segment: %s mode %d\n", vendor, mode);

    int pushed = 0;
    while (pushed < kJobsPerSegment) {
      AwReadyRule aw = AwReadyRule::kFree;
      WReadyRule w = WReadyRule::kFree;
      if (w_waits) {
        w = WReadyRule::kAfterAwValid;
        aw = jobs % 2 ? AwReadyRule::kAfterWValid : AwReadyRule::kFree;
      } else {
        aw = env.rng.chance(0.5) ? AwReadyRule::kAfterWValid : AwReadyRule::kAfterWLast;
      }
      shape_traffic(env, aw, w);
      const uint64_t bursts_before = env.bench.mem.write_bursts;

      // One job, or two of one level so that the die senses one level
      std::vector<ryg::Descriptor> batch = {draw_job(env)};
      if (pushed + 1 < kJobsPerSegment && env.rng.chance(0.4)) {
        ryg::Descriptor second = draw_job(env);
        second.level = batch.front().level;
        batch.push_back(second);
      }
      for (const ryg::Descriptor& desc : batch) {
        if (desc.classify) env.write_class_maps(desc);
        std::printf("push job %04x: mode %u level %u order %u pages %u beats %u levels %u step %u "
                    "repeat %u%s%s%s%s%s\n",
                    desc.job_id, desc.mode, desc.level, desc.order, desc.pages, desc.page_beats,
                    desc.levels, desc.step, desc.repeat, desc.read_records ? " records" : "",
                    desc.hist_dump ? " dump" : "", desc.window ? " window" : "",
                    desc.classify ? " classify" : "", desc.llr ? " llr" : "");
        env.sb.push(desc);
      }
      for (size_t index = 0; index < batch.size(); ++index) {
        const bool later_histogram =
            index + 1 < batch.size() && batch[index + 1].order != ryg::ORDER_BISECTING;
        const bool later_llr = index + 1 < batch.size() && batch[index + 1].llr;
        JobOptions options;
        options.limit = kJobLimit;
        options.readback = !later_histogram && env.rng.chance(0.5);
        options.llr_registers = !later_llr;
        const JobReport report = env.sb.finish(options);
        env.sb.check_equal(format("job %04x status", report.desc.job_id),
                           RYG_COMP_STATUS(report.comp_lo), RYG_STATUS_OK);
      }
      pushed += static_cast<int>(batch.size());
      jobs += static_cast<int>(batch.size());
      bursts_by_rule[rule_name(aw, w)] += env.bench.mem.write_bursts - bursts_before;
    }

    // Every write has landed before the next segment's tables are loaded
    env.expect(env.wait_idle(200000), format("segment %d: block never idle", segment));
    env.expect(env.bench.mem.idle() && env.bench.mem.w_beats_open() == 0,
               format("segment %d: write bursts left open", segment));
  }

  // Every behaviour met real bursts
  const AxiMemory& mem = env.bench.mem;
  for (const auto& rule : bursts_by_rule) {
    std::printf("%s: %llu write bursts\n", rule.first.c_str(),
                static_cast<unsigned long long>(rule.second));
    env.expect(rule.second > 0, format("no write burst under %s", rule.first.c_str()));
  }
  std::printf("figure axi_bursts_w_first %llu\n",
              static_cast<unsigned long long>(mem.bursts_w_first));
  std::printf("figure axi_bursts_aw_first %llu\n",
              static_cast<unsigned long long>(mem.bursts_aw_first));
  if (!w_waits) env.expect(mem.bursts_w_first > 0, "no burst had W beats taken ahead of its AW");
}

TestRegistration axi_aw_waits_for_w("axi_aw_waits_for_w", [](TestEnv& env) {
  write_order_stream(env, false);
});

TestRegistration axi_w_waits_for_aw("axi_w_waits_for_aw", [](TestEnv& env) {
  write_order_stream(env, true);
});

}  // namespace
}  // namespace tb
