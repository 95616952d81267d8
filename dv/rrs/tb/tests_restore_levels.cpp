// ============================================================================
// tests_restore_levels.cpp
// Level changes of the reads after a restore
// ============================================================================

#include <algorithm>
#include <set>

#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

constexpr int kOk = RYG_RRS_ST_OK;
constexpr int kRestoreModes = 0x3;

// Level cache of one die as the reads and the restore leave it
struct LevelCache {
  std::array<int, kLevelEntries> offset{};
  std::array<bool, kLevelEntries> valid{};
};

// Feature addresses of the level changes before each array read of a die,
// in the PHY entries from index from on
std::vector<std::set<int>> level_changes(RrsEnv& env, int die, size_t from) {
  std::vector<std::set<int>> reads;
  std::set<int> changes;
  bool feature = false;
  const auto& entries = env.bench.phy.entries;
  for (size_t index = from; index < entries.size(); ++index) {
    const PhyEntry& entry = entries[index];
    if (entry.target != die) continue;
    const bool command = entry.kind == static_cast<int>(RYG_RRS_PHY_CMD);
    if (feature && entry.kind == static_cast<int>(RYG_RRS_PHY_ADDR))
      changes.insert(static_cast<int>(entry.arg & 0xFF));
    feature = command && static_cast<uint8_t>(entry.arg) == env.profile.feature_cmd;
    if (command && static_cast<uint8_t>(entry.arg) == env.profile.read_cmd) {
      reads.push_back(changes);
      changes.clear();
    }
  }
  if (!changes.empty()) reads.push_back(changes);
  return reads;
}

std::string text(const std::set<int>& addresses) {
  std::string out;
  for (int address : addresses) out += format(" %02Xh", address);
  return out.empty() ? " none" : out;
}

// ----------------------------------------------------------------------------
// Reads and their expected level changes
// ----------------------------------------------------------------------------
struct Read {
  int die = 0;
  int page_type = kPtSlc;
  int group = 0;
  std::vector<bool> verdicts = {true};
};

// Level changes that a hard read at a step needs by the cache, which then
// takes the offsets of every level of the changed templates
std::set<int> expected_changes(RrsEnv& env, LevelCache& cache, const Read& read, int step) {
  const RrsConfigImage& config = env.bench.config;
  const PageType& type = config.page_type[static_cast<size_t>(read.page_type)];
  const int mode = type.mode;
  const ModeOffsets offsets = read_offsets(config, read.group, mode, step, -1, 0);
  std::set<int> changes;
  for (int level = 0; level < mode_levels(mode); ++level) {
    if (!((type.level_mask >> level) & 1u)) continue;
    const int entry = level_index(mode, level);
    if (!cache.valid[static_cast<size_t>(entry)] ||
        cache.offset[static_cast<size_t>(entry)] != offsets[static_cast<size_t>(level)])
      changes.insert(env.profile.feature_addr(mode, level));
  }
  for (int level = 0; level < mode_levels(mode); ++level) {
    const int entry = level_index(mode, level);
    if (changes.count(env.profile.feature_addr(mode, level)) == 0) continue;
    cache.offset[static_cast<size_t>(entry)] = offsets[static_cast<size_t>(level)];
    cache.valid[static_cast<size_t>(entry)] = true;
  }
  return changes;
}

// Runs one request alone and checks its level changes and the die's offsets
int run_read(RrsEnv& env, std::array<LevelCache, 4>& caches, const Read& read,
             const std::string& phase) {
  const int attempts = static_cast<int>(read.verdicts.size());
  RrsRequest request = env.request(read.die, read.page_type, 64, attempts);
  request.group = read.group;
  const size_t from = env.bench.phy.entries.size();
  env.submit(request, read.verdicts);
  env.drain();
  env.expect_completion(request, kOk, attempts);

  LevelCache& cache = caches[static_cast<size_t>(read.die)];
  const std::vector<std::set<int>> seen = level_changes(env, read.die, from);
  const int retry_steps = env.setup.retry_steps;
  const int history = static_cast<int>(env.read(RYG_RRS_HISTORY(read.group)) & 0x1F);
  int changes = 0;
  if (static_cast<int>(seen.size()) != attempts)
    env.expect(false, format("%s: die %d page type %d made %zu array reads, expected %d",
                             phase.c_str(), read.die, read.page_type, seen.size(), attempts));
  for (int attempt = 0; attempt < attempts && attempt < static_cast<int>(seen.size());
       ++attempt) {
    const int step = (history + attempt) % retry_steps;
    const std::set<int> expected = expected_changes(env, cache, read, step);
    changes += static_cast<int>(expected.size());
    const std::set<int>& got = seen[static_cast<size_t>(attempt)];
    env.expect(got == expected,
               format("%s: die %d page type %d group %d step %d issued level changes%s, "
                      "expected%s",
                      phase.c_str(), read.die, read.page_type, read.group, step,
                      text(got).c_str(), text(expected).c_str()));
  }

  // The die holds what the cache holds
  for (int mode = 0; mode < 2; ++mode)
    for (int level = 0; level < mode_levels(mode); ++level) {
      const size_t entry = static_cast<size_t>(level_index(mode, level));
      const int applied = env.bench.dies[read.die].applied_offset(static_cast<int>(entry));
      if (cache.valid[entry] && applied != cache.offset[entry])
        env.expect(false, format("%s: die %d level entry %zu at %d, the cache holds %d",
                                 phase.c_str(), read.die, entry, applied, cache.offset[entry]));
    }
  return changes;
}

// ----------------------------------------------------------------------------
// Restore, then reads at offset 0 and away from it
// ----------------------------------------------------------------------------
// Moves the SLC and MLC levels of every die away from 0 through group 1. Left
// running, two requests a die fill the eight contexts, so none is accepted
// after an abort.
void move_levels(RrsEnv& env, bool leave_running) {
  for (int level = 0; level < 15; ++level) env.set_tracked(1, level, 6 + 3 * level);
  for (int die = 0; die < 4; ++die)
    for (int type : {kPtSlc, kPtMlcLower, kPtMlcUpper}) {
      if (leave_running && type == (die % 2 ? kPtSlc : kPtMlcLower)) continue;
      RrsRequest request = env.request(die, type, 64, leave_running ? 3 : 1);
      request.group = 1;
      env.submit(request, leave_running ? std::vector<bool>{false, false, true}
                                        : std::vector<bool>{true});
    }
  if (!leave_running) env.drain();
}

void restore_case(RrsEnv& env, const std::string& profile, bool abort) {
  Setup setup;
  setup.profile = profile;
  setup.restore_modes = kRestoreModes;
  env.start(setup);
  env.configure(setup);
  const std::string run = format("%s after %s", profile.c_str(), abort ? "abort" : "reset");

  // Every die unknown, its levels elsewhere
  if (abort) {
    env.bench.tolerate(1u << RYG_RRS_ST_ABORTED);
    env.bench.decoder.latency_min = 150;
    env.bench.decoder.latency_max = 200;
    const size_t reads = env.bench.dies.reads.size();
    move_levels(env, true);
    env.run_until(
        [&]() {
          return env.bench.dies.reads.size() >= reads + 6 && env.bench.requests.queue.empty() &&
                 !env.bench.requests.presenting();
        },
        200000, "six array reads");
    env.bench.abort();
    env.wait_idle(2000);
    env.drain();
    env.bench.decoder.latency_min = 3;
    env.bench.decoder.latency_max = 24;
    env.bench.tolerate(0);
  } else {
    move_levels(env, false);
    env.reset_block();
    env.configure(setup);
  }
  env.write(RYG_RRS_IRQ_STATUS, RYG_RRS_IRQ_ALL);
  const uint32_t before = env.status();
  env.expect(RYG_RRS_STATUS_UNKNOWN(before) == 0xF,
             format("%s: STATUS %08X before the restore, every die should be unknown",
                    run.c_str(), before));

  // Restore of SLC and MLC
  const size_t from = env.bench.phy.entries.size();
  env.restore(200000);
  const uint32_t after = env.status();
  env.expect(!(after & RYG_RRS_STATUS_RESTORE_FAILED) && RYG_RRS_STATUS_UNKNOWN(after) == 0,
             format("%s: STATUS %08X after the restore", run.c_str(), after));

  std::array<LevelCache, 4> caches{};
  std::set<int> every;
  for (int mode = 0; mode < 4; ++mode)
    if ((kRestoreModes >> mode) & 1)
      for (int level = 0; level < mode_levels(mode); ++level)
        every.insert(env.profile.feature_addr(mode, level));
  for (int die = 0; die < 4; ++die) {
    std::set<int> written;
    for (const auto& changes : level_changes(env, die, from))
      written.insert(changes.begin(), changes.end());
    env.expect(written == every, format("%s: the restore wrote%s on die %d, expected%s",
                                        run.c_str(), text(written).c_str(), die,
                                        text(every).c_str()));
    for (int mode = 0; mode < 4; ++mode)
      if ((kRestoreModes >> mode) & 1)
        for (int level = 0; level < mode_levels(mode); ++level) {
          const size_t entry = static_cast<size_t>(level_index(mode, level));
          caches[static_cast<size_t>(die)].offset[entry] = 0;
          caches[static_cast<size_t>(die)].valid[entry] = true;
          const int applied = env.bench.dies[die].applied_offset(static_cast<int>(entry));
          env.expect(applied == 0, format("%s: die %d level entry %zu at %d after the restore",
                                          run.c_str(), die, entry, applied));
        }
  }

  // First read of each die, every offset 0: no level change
  static const int kFirstTypes[] = {kPtSlc, kPtMlcLower, kPtMlcUpper, kPtMlcUpper};
  for (int die = 0; die < 4; ++die) {
    Read read;
    read.die = die;
    read.page_type = kFirstTypes[(die + static_cast<int>(env.seed)) % 4];
    const int changes = run_read(env, caches, read, run + ", first read");
    env.expect(changes == 0, run + ": the cache model expects a change on a first read");
  }

  // Offsets away from 0: group 2 moves levels 0 and 2, a retry adds step 1
  const std::array<int, 15> moved = {5, 0, -7, 4, -3, 2, -2, 1, -1, 3, -4, 6, -6, 7, -5};
  for (int level = 0; level < 15; ++level) env.set_tracked(2, level, moved[level]);
  const std::vector<Read> later = {
      {2, kPtMlcUpper, 2, {true}},        {1, kPtMlcLower, 2, {true}},
      {1, kPtMlcUpper, 2, {true}},        {1, kPtMlcUpper, 2, {true}},
      {0, kPtSlc, 2, {true}},             {0, kPtSlc, 2, {true}},
      {3, kPtMlcUpper, 2, {false, true}}, {2, kPtMlcUpper, 0, {true}},
      {3, kPtMlcLower, 0, {true}},
  };
  int changes = 0;
  for (const Read& read : later) changes += run_read(env, caches, read, run + ", later read");
  env.expect(changes > 0, run + ": the later reads expect no level change");
  std::printf("figure later_changes_%s_%s %d\n", profile.c_str(), abort ? "abort" : "reset",
              changes);
}

TestRegistration after_reset("restore_levels_after_reset", [](RrsEnv& env) {
  restore_case(env, "rrs_vendor_a", false);
  restore_case(env, "rrs_vendor_q", false);
});

TestRegistration after_abort("restore_levels_after_abort", [](RrsEnv& env) {
  restore_case(env, "rrs_vendor_a", true);
  restore_case(env, "rrs_vendor_q", true);
});

}  // namespace
}  // namespace tb::rrs
