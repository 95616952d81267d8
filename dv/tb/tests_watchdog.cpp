// ============================================================================
// tests_watchdog.cpp
// Watchdog expiry at the edges of its count
// ============================================================================

#include <algorithm>
#include <vector>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

constexpr uint64_t kFlushAfterEvent = 8;
constexpr int kGapBeat = 20;   // the gap follows this beat of the burst

enum class Stall { kFirstBeat, kBeatGap, kRefusedEntry };

const char* stall_name(Stall stall) {
  switch (stall) {
    case Stall::kFirstBeat: return "first beat after the DOUT";
    case Stall::kBeatGap: return "gap between two beats";
    default: return "entry refused";
  }
}

ryg::Descriptor watchdog_job(TestEnv& env) {
  ryg::Descriptor desc = env.descriptor();
  desc.levels = 4;
  desc.step = 16;
  desc.start = -32;
  desc.page_beats = 64;
  desc.read_records = true;
  desc.hist_dump = true;
  return desc;
}

// ----------------------------------------------------------------------------
// One job with one stall of the given length in its second read
// ----------------------------------------------------------------------------
void run_stall(TestEnv& env, uint32_t watchdog, Stall stall, uint32_t stalled) {
  PhyModel& phy = env.bench.phy;
  const bool expire = stalled >= watchdog;
  const std::string label = format("WATCHDOG %u, %s, %u stalled cycles", watchdog,
                                   stall_name(stall), stalled);
  const size_t burst = phy.bursts.size() + 1;
  const int number = static_cast<int>(burst);

  // Beats come at one a cycle except at the stall
  const int cycles = static_cast<int>(stalled);
  switch (stall) {
    case Stall::kFirstBeat: phy.delay_first_beat(number, cycles + 1); break;
    case Stall::kBeatGap: phy.delay_beat(number, kGapBeat + 1, cycles + 1); break;
    case Stall::kRefusedEntry: phy.refuse_entries_for(number, 1, cycles); break;
  }
  const ryg::Descriptor desc = watchdog_job(env);
  const uint64_t pushed = env.bench.cycle;
  env.sb.push(desc);
  bool posted = false;
  for (int poll = 0; poll < 100000 && !posted; ++poll)
    posted = (env.status() & RYG_STATUS_COMP_VALID) != 0;
  env.expect(posted, format("%s: no completion", label.c_str()));
  const uint64_t flush = phy.first_flush_from(pushed);

  // The stall as the PHY made it
  bool made = phy.bursts.size() > burst;
  uint64_t counted_from = 0;
  uint64_t expiry = 0;
  if (made) {
    const PhyBurst& delayed = phy.bursts[burst];
    const uint64_t dout = phy.entries[static_cast<size_t>(delayed.entry)].cycle;
    switch (stall) {
      case Stall::kFirstBeat:
        counted_from = dout;
        made = phy.delay_start_cycle == dout &&
               (delayed.beats.empty() || delayed.first_cycle == dout + stalled + 1);
        break;
      case Stall::kBeatGap:
        counted_from = phy.delay_start_cycle;
        made = delayed.beats.size() >= static_cast<size_t>(kGapBeat) &&
               counted_from == delayed.first_cycle + kGapBeat - 1 &&
               (delayed.beats.size() == static_cast<size_t>(kGapBeat) ||
                delayed.last_cycle == delayed.first_cycle + delayed.beats.size() - 1 + stalled);
        break;
      case Stall::kRefusedEntry:
        counted_from = phy.refusal_start_cycle;
        made = delayed.complete && phy.refusal_start_cycle > delayed.last_cycle &&
               phy.refusal_cycles.size() == stalled;
        if (made && !expire && phy.refusal_start_entry < phy.entries.size())
          made = phy.entries[phy.refusal_start_entry].cycle == phy.refusal_cycles.back() + 1;
        if (phy.refusal_cycles.size() >= watchdog) expiry = phy.refusal_cycles[watchdog - 1];
        break;
    }
    if (stall != Stall::kRefusedEntry) expiry = counted_from + watchdog;
  }
  env.expect(made || (expire && flush != 0 && flush < counted_from + watchdog),
             format("%s: the PHY did not make the stall", label.c_str()));
  std::printf("%s: counted from cycle %llu, flush in cycle %llu\n", label.c_str(),
              static_cast<unsigned long long>(counted_from),
              static_cast<unsigned long long>(flush));

  // Expiry on the WATCHDOG-th stalled cycle and no earlier
  if (!expire) {
    env.expect(flush == 0,
               format("%s: flush in cycle %llu, %lld cycles after the stall began, expected none",
                      label.c_str(), static_cast<unsigned long long>(flush),
                      static_cast<long long>(flush - counted_from)));
  } else {
    if (stall == Stall::kRefusedEntry && phy.refusal_cycles.size() < watchdog)
      env.sb.fail(format("%s: flush in cycle %llu after %zu refused cycles", label.c_str(),
                         static_cast<unsigned long long>(flush), phy.refusal_cycles.size()));
    else if (!(flush != 0 && flush >= expiry && flush <= expiry + kFlushAfterEvent))
      env.sb.fail(
          format("%s: flush in cycle %llu, expected cycle %llu (the stalled cycle that reaches "
                 "WATCHDOG) to %llu",
                 label.c_str(), static_cast<unsigned long long>(flush),
                 static_cast<unsigned long long>(expiry),
                 static_cast<unsigned long long>(expiry + kFlushAfterEvent)));
    env.expect(env.status() & RYG_STATUS_RESTORE_PEND,
               format("%s: no restore pending after the timeout", label.c_str()));
  }

  JobOptions options;
  if (expire) {
    options.ending = Ending::kFailed;
    options.failed_status = RYG_STATUS_PHY_TIMEOUT;
  }
  const JobReport report = env.sb.finish(options);
  env.sb.check_equal(format("%s: status", label.c_str()), RYG_COMP_STATUS(report.comp_lo),
                     expire ? RYG_STATUS_PHY_TIMEOUT : RYG_STATUS_OK);
}

// ----------------------------------------------------------------------------
// WATCHDOG - 1 and WATCHDOG stalled cycles, for several WATCHDOG values
// ----------------------------------------------------------------------------
TestRegistration watchdog_first_beat("watchdog_first_beat", [](TestEnv& env) {
  env.start();
  env.configure("vendor_a", RYG_MODE_SLC);

  // A short array read keeps the refused DOUT of every page read well under
  // the smallest WATCHDOG
  VendorProfile quick = env.profile;
  quick.t_read = 16;
  env.bench.dies.set_profile(quick);

  std::vector<uint32_t> watchdogs = {40, 90};
  while (watchdogs.size() < 4) {
    const uint32_t drawn = static_cast<uint32_t>(env.rng.range(41, 89));
    if (std::find(watchdogs.begin(), watchdogs.end(), drawn) == watchdogs.end())
      watchdogs.push_back(drawn);
  }
  for (uint32_t watchdog : watchdogs) {
    env.sb.write(RYG_WATCHDOG, watchdog);
    for (Stall stall : {Stall::kFirstBeat, Stall::kBeatGap, Stall::kRefusedEntry}) {
      run_stall(env, watchdog, stall, watchdog - 1);
      run_stall(env, watchdog, stall, watchdog);
    }
  }

  // The restore left by the last timeout, with the watchdog off
  env.sb.write(RYG_WATCHDOG, 0);
  env.run(watchdog_job(env));
  env.expect(!(env.status() & RYG_STATUS_RESTORE_PEND), "restore pending after the last job");
});

}  // namespace
}  // namespace tb
