// ============================================================================
// tests_template_offsets.cpp
// Offset bytes of restores and job templates
// ============================================================================

#include <array>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

// ----------------------------------------------------------------------------
// Offset fields and command tables
// ----------------------------------------------------------------------------
struct OffsetField {
  const char* name;
  int encoding;
  int width;
  int bit_pos;
  uint8_t const_bits;
  int min_offset;
  int max_offset;
};

// Offset 0 encodes to a different byte in every field
const OffsetField kFields[] = {
    {"two's complement, 8 bits", kTwos, 8, 0, 0x00, -128, 127},
    {"offset binary, 8 bits", kOffsetBinary, 8, 0, 0x00, -128, 127},
    {"sign-magnitude, 6 bits at bit 1", kSignMagnitude, 6, 1, 0x81, -31, 31},
    {"offset binary, 5 bits at bit 2", kOffsetBinary, 5, 2, 0x03, -16, 15},
    {"two's complement, 4 bits at bit 4", kTwos, 4, 4, 0x0A, -8, 7},
};
constexpr int kFieldCount = static_cast<int>(sizeof(kFields) / sizeof(kFields[0]));
constexpr int kTwos8 = 0;
constexpr int kOffsetBinary8 = 1;

// Level-table entries of the test: SLC level 0, MLC levels 0 and 1
constexpr int kLevelEntries = 3;

struct LevelUse {
  int mode;
  int level;
};

const LevelUse kLevels[kLevelEntries] = {{RYG_MODE_SLC, 0}, {RYG_MODE_MLC, 0}, {RYG_MODE_MLC, 1}};

// Vendor command bytes of the start and end templates, by mode
constexpr uint8_t kStartCommand[2] = {0xD8, 0xDB};
constexpr uint8_t kEndCommand[2] = {0xD9, 0xDC};

// Start and end templates of SLC and MLC carry the offset byte after a
// vendor command. The start marker opens each start template, so the
// harness finds the job, and the end marker closes each end template.
using LevelFields = std::array<int, kLevelEntries>;

TableImage offset_tables(const VendorProfile& profile, const LevelFields& fields) {
  TableImage image;
  unsigned next = 0;
  auto place = [&](unsigned kind, unsigned arg) { image.templates[next++] = RYG_TPL(kind, arg); };

  // Job start and end
  for (int mode = RYG_MODE_SLC; mode <= RYG_MODE_MLC; ++mode) {
    const unsigned start_at = next;
    place(RYG_TPL_TIMING, kStartMarker);
    place(RYG_TPL_CMD, kStartCommand[mode]);
    place(RYG_TPL_DIN_OFFSET, 0);
    place(RYG_TPL_END, 0);
    const unsigned end_at = next;
    place(RYG_TPL_WAIT_RB, 0);
    place(RYG_TPL_CMD, kEndCommand[mode]);
    place(RYG_TPL_DIN_OFFSET, 0);
    place(RYG_TPL_TIMING, kEndMarker);
    place(RYG_TPL_END, 0);
    image.mode_word[mode] = RYG_MODE_START(start_at) | RYG_MODE_END(end_at);
  }

  // Page read
  const unsigned read_at = next;
  place_page_read(profile, place);

  // Level changes, offset in P1
  for (int index = 0; index < kLevelEntries; ++index) {
    const OffsetField& field = kFields[fields[static_cast<size_t>(index)]];
    const unsigned change_at = next;
    place(RYG_TPL_CMD, profile.feature_cmd);
    place(RYG_TPL_ADDR, static_cast<unsigned>(profile.feature_addr_base + index));
    place(RYG_TPL_DIN_OFFSET, 0);
    for (int param = 1; param < 4; ++param) place(RYG_TPL_DIN, profile.param_fill);
    place(RYG_TPL_END, 0);
    image.level_word0[index] = RYG_LW0_CHANGE_START(change_at) | RYG_LW0_READ_START(read_at) |
                               RYG_LW0_ENCODING(field.encoding) |
                               RYG_LW0_FIELD_WIDTH(field.width) | RYG_LW0_BIT_POS(field.bit_pos) |
                               (profile.polarity ? RYG_LW0_POLARITY : 0u);
    image.level_word1[index] = RYG_LW1_CONST_BITS(field.const_bits) |
                               RYG_LW1_MIN_OFFSET(static_cast<unsigned>(field.min_offset)) |
                               RYG_LW1_MAX_OFFSET(static_cast<unsigned>(field.max_offset));
  }
  return image;
}

VendorProfile field_profile(const VendorProfile& base, const OffsetField& field) {
  VendorProfile profile = base;
  profile.encoding = field.encoding;
  profile.field_width = field.width;
  profile.bit_pos = field.bit_pos;
  profile.const_bits = field.const_bits;
  profile.min_offset = field.min_offset;
  profile.max_offset = field.max_offset;
  return profile;
}

// The die model decodes an offset byte with the profile it holds, so each die
// takes the profile of the level that a SET FEATURES names, before the data
// cycles of the feature arrive
struct FeatureFollower {
  std::vector<VendorProfile> by_index;
  size_t cursor = 0;
  std::array<bool, kTargets> named{};
};

void follow_feature_levels(TestEnv& env, const std::shared_ptr<FeatureFollower>& follower) {
  follower->cursor = env.bench.phy.entries.size();
  env.bench.monitors.push_back([&env, follower]() {
    const auto& entries = env.bench.phy.entries;
    const VendorProfile& base = follower->by_index.front();
    for (; follower->cursor < entries.size(); ++follower->cursor) {
      const PhyEntry& entry = entries[follower->cursor];
      bool& open = follower->named[static_cast<size_t>(entry.target)];
      if (entry.kind == RYG_PHY_CMD) {
        open = entry.arg == base.feature_cmd;
      } else if (entry.kind == RYG_PHY_ADDR && open) {
        const int index = static_cast<int>(entry.arg) - base.feature_addr_base;
        if (index >= 0 && index < static_cast<int>(follower->by_index.size()))
          env.bench.dies[entry.target].set_profile(follower->by_index[static_cast<size_t>(index)]);
        open = false;
      } else {
        open = false;
      }
    }
  });
}

// ----------------------------------------------------------------------------
// Entries the specification gives for a job
// ----------------------------------------------------------------------------
struct WantedEntry {
  int kind;
  int target;
  unsigned arg;
  std::string what;
};

// Encoded offset byte of a level-table entry
uint8_t offset_byte(const TableImage& image, int index, int offset) {
  const uint32_t word0 = image.level_word0[index];
  const uint32_t word1 = image.level_word1[index];
  const unsigned encoding = (word0 >> 16) & 0x3;
  const unsigned width = (word0 >> 20) & 0xF;
  const unsigned bit_pos = (word0 >> 24) & 0x7;
  const unsigned const_bits = word1 & 0xFF;
  const unsigned low = (1u << width) - 1u;
  const unsigned mask = (low << bit_pos) & 0xFFu;
  unsigned field = 0;
  if (encoding == 0) {
    field = static_cast<unsigned>(offset) & low;
  } else if (encoding == 1) {
    field = (offset < 0 ? 1u << (width - 1) : 0u) |
            (static_cast<unsigned>(std::abs(offset)) & (low >> 1));
  } else {
    field = static_cast<unsigned>(offset + (1 << (width - 1))) & low;
  }
  return static_cast<uint8_t>((const_bits & ~mask & 0xFFu) | ((field << bit_pos) & mask));
}

void walk_template(const TableImage& image, unsigned first, int target, uint8_t offset,
                   const ryg::Descriptor& desc, uint32_t row, const std::string& what,
                   std::vector<WantedEntry>& wanted) {
  for (unsigned step = 0; step < 128; ++step) {
    const uint32_t word = image.templates[(first + step) % 128];
    const unsigned kind = (word >> 12) & 0xF;
    const unsigned arg = word & 0xFFF;
    WantedEntry entry{-1, target, 0, format("%s, entry %u", what.c_str(), step)};
    switch (kind) {
      case RYG_TPL_CMD: entry.kind = RYG_PHY_CMD; entry.arg = arg & 0xFF; break;
      case RYG_TPL_ADDR: entry.kind = RYG_PHY_ADDR; entry.arg = arg & 0xFF; break;
      case RYG_TPL_ADDR_COL:
        entry.kind = RYG_PHY_ADDR;
        entry.arg = (desc.column >> (8 * (arg & 1))) & 0xFF;
        break;
      case RYG_TPL_ADDR_ROW:
        entry.kind = RYG_PHY_ADDR;
        entry.arg = (arg & 3) == 3 ? 0 : (row >> (8 * (arg & 3))) & 0xFF;
        break;
      case RYG_TPL_DIN: entry.kind = RYG_PHY_DIN; entry.arg = arg & 0xFF; break;
      case RYG_TPL_DIN_OFFSET: entry.kind = RYG_PHY_DIN; entry.arg = offset; break;
      case RYG_TPL_WAIT: entry.kind = RYG_PHY_WAIT; entry.arg = arg; break;
      case RYG_TPL_WAIT_RB: entry.kind = RYG_PHY_WAIT_RB; break;
      case RYG_TPL_TIMING: entry.kind = RYG_PHY_TIMING; entry.arg = arg; break;
      case RYG_TPL_DOUT: entry.kind = RYG_PHY_DOUT; entry.arg = desc.page_beats; break;
      default: return;
    }
    wanted.push_back(entry);
  }
}

// Template starts of the mode and level tables
uint32_t mode_start(const TableImage& image, int mode) { return image.mode_word[mode] & 0x7F; }
uint32_t mode_end(const TableImage& image, int mode) {
  return (image.mode_word[mode] >> 8) & 0x7F;
}
uint32_t change_start(const TableImage& image, int index) {
  return image.level_word0[index] & 0x7F;
}
uint32_t read_start(const TableImage& image, int index) {
  return (image.level_word0[index] >> 8) & 0x7F;
}

struct PendingRestore {
  int target;
  int mode;
  int index;
};

// The pending restore (level change to 0 and the job-end template of its
// mode), the job-start template, every read of a histogram job, and the
// job's own restore
std::vector<WantedEntry> job_entries(const TableImage& image, const ryg::Descriptor& desc,
                                     const PendingRestore* pending) {
  std::vector<WantedEntry> wanted;
  const int target = static_cast<int>(desc.target);
  const int mode = static_cast<int>(desc.mode);
  const int index = level_index(mode, static_cast<int>(desc.level));
  if (pending) {
    const uint8_t zero = offset_byte(image, pending->index, 0);
    walk_template(image, change_start(image, pending->index), pending->target, zero, desc, 0,
                  "pending restore, level change", wanted);
    walk_template(image, mode_end(image, pending->mode), pending->target, zero, desc, 0,
                  "pending restore, end template", wanted);
  }
  walk_template(image, mode_start(image, mode), target, offset_byte(image, index, 0), desc, 0,
                "start template", wanted);

  bool first = true;
  int previous = 0;
  for (uint32_t page = 0; page < desc.pages; ++page) {
    for (uint32_t level = 0; level < desc.levels; ++level) {
      const int step = static_cast<int>(level * desc.step);
      const int offset = desc.order == ryg::ORDER_ASCENDING ? desc.start + step : desc.start - step;
      const uint8_t byte = offset_byte(image, index, offset);
      for (uint32_t repeat = 0; repeat < desc.repeat; ++repeat) {
        if (first || offset != previous)
          walk_template(image, change_start(image, index), target, byte, desc, 0,
                        format("page %u, level change to %d", page, offset), wanted);
        walk_template(image, read_start(image, index), target, 0, desc, desc.page_row(page),
                      format("page %u, read at %d", page, offset), wanted);
        first = false;
        previous = offset;
      }
    }
  }

  const uint8_t zero = offset_byte(image, index, 0);
  walk_template(image, change_start(image, index), target, zero, desc, 0,
                "own restore, level change", wanted);
  walk_template(image, mode_end(image, mode), target, zero, desc, 0, "own restore, end template",
                wanted);
  return wanted;
}

// The start template of a job with no restore pending, and the first entry
// of its first level change
std::vector<WantedEntry> opening_entries(const TableImage& image, const ryg::Descriptor& desc) {
  std::vector<WantedEntry> wanted;
  const int target = static_cast<int>(desc.target);
  const int index = level_index(static_cast<int>(desc.mode), static_cast<int>(desc.level));
  walk_template(image, mode_start(image, static_cast<int>(desc.mode)), target,
                offset_byte(image, index, 0), desc, 0, "start template", wanted);
  std::vector<WantedEntry> change;
  walk_template(image, change_start(image, index), target, offset_byte(image, index, desc.start),
                desc, 0, format("level change to %d", desc.start), change);
  if (!change.empty()) wanted.push_back(change.front());
  return wanted;
}

const char* kind_name(int kind) {
  static const char* const kNames[] = {"CMD", "ADDR", "DIN", "DOUT", "WAIT", "WAIT_RB", "TIMING",
                                       "reserved"};
  return kind >= 0 && kind < 8 ? kNames[kind] : "none";
}

// Every logged entry from first on, in order, against the wanted list
void compare_entries(TestEnv& env, const std::string& what, size_t first,
                     const std::vector<WantedEntry>& wanted) {
  const auto& entries = env.bench.phy.entries;
  const size_t seen = entries.size() - first;
  int reported = 0;
  for (size_t k = 0; k < wanted.size() && k < seen && reported < 8; ++k) {
    const PhyEntry& entry = entries[first + k];
    const WantedEntry& want = wanted[k];
    if (entry.kind == want.kind && entry.target == want.target && entry.arg == want.arg) continue;
    ++reported;
    env.sb.fail(format("%s, %s: %s %02X on target %d in cycle %llu, expected %s %02X on target %d",
                       what.c_str(), want.what.c_str(), kind_name(entry.kind), entry.arg,
                       entry.target, static_cast<unsigned long long>(entry.cycle),
                       kind_name(want.kind), want.arg, want.target));
  }
  if (seen != wanted.size())
    env.sb.fail(format("%s: %zu PHY entries, expected %zu", what.c_str(), seen, wanted.size()));
}

// ----------------------------------------------------------------------------
// One restore left pending, then a job of another level
// ----------------------------------------------------------------------------
struct Pairing {
  int restored_field;
  int job_field;
  int restored_entry;   // level-table entry of the aborted job
  int job_entry;        // level-table entry of the next job
  int restored_target;
  int job_target;
  uint32_t job_order;
};

ryg::Descriptor pairing_job(TestEnv& env, int entry, int target) {
  ryg::Descriptor desc = env.descriptor();
  desc.target = static_cast<uint32_t>(target);
  desc.mode = static_cast<uint32_t>(kLevels[entry].mode);
  desc.level = static_cast<uint32_t>(kLevels[entry].level);
  desc.order = ryg::ORDER_ASCENDING;
  desc.start = -6;
  desc.step = 3;
  desc.levels = 5;
  desc.page_beats = 64;
  desc.read_records = true;
  desc.hist_dump = true;
  return desc;
}

void run_pairing(TestEnv& env, const Pairing& pairing) {
  const std::string label =
      format("restore of %s in entry %d on target %d, then %s in entry %d on target %d",
             kFields[pairing.restored_field].name, pairing.restored_entry, pairing.restored_target,
             kFields[pairing.job_field].name, pairing.job_entry, pairing.job_target);
  std::printf("pairing: %s\n", label.c_str());

  // Tables and die profiles of this pairing
  LevelFields fields{};
  fields.fill(kTwos8);
  fields[static_cast<size_t>(pairing.restored_entry)] = pairing.restored_field;
  fields[static_cast<size_t>(pairing.job_entry)] = pairing.job_field;
  const TableImage image = offset_tables(env.profile, fields);
  env.sb.load_tables(image);
  auto follower = std::make_shared<FeatureFollower>();
  for (int field : fields) follower->by_index.push_back(field_profile(env.profile, kFields[field]));
  follow_feature_levels(env, follower);
  const uint32_t before = env.status();
  env.expect(!(before & RYG_STATUS_RESTORE_PEND),
             format("%s: a restore is pending before the first job", label.c_str()));

  // The first job stops after the first entry of its first level change
  ryg::Descriptor stopped = pairing_job(env, pairing.restored_entry, pairing.restored_target);
  const int set = env.sb.model().next_set();
  const size_t stopped_first = env.bench.phy.entries.size();
  env.sb.push(stopped);
  const uint32_t feature_cmd = env.profile.feature_cmd;
  size_t seen = stopped_first;
  bool started = false;
  const bool reached = env.bench.run_until([&]() {
    const auto& entries = env.bench.phy.entries;
    for (; seen < entries.size(); ++seen) {
      if (entries[seen].kind == RYG_PHY_TIMING && entries[seen].arg == kStartMarker)
        started = true;
      if (started && entries[seen].kind == RYG_PHY_CMD && entries[seen].arg == feature_cmd)
        return true;
    }
    return false;
  }, 200000);
  env.bench.phy.refuse_entries(-1, 0);
  env.expect(reached, format("%s: the first level change never started", label.c_str()));
  bool filled = false;
  for (int poll = 0; poll < 2000 && !filled && set >= 0; ++poll)
    filled = RYG_STATUS_SET_STATE(env.status(), set) == RYG_SET_FILL;
  env.expect(filled, format("%s: the first job never took set %d", label.c_str(), set));

  env.sb.command(RYG_CMD_ABORT);
  JobOptions aborted;
  aborted.ending = Ending::kAborted;
  aborted.readback = false;
  aborted.llr_registers = false;
  aborted.set_acquired = 1;
  env.sb.finish(aborted);
  env.expect(env.status() & RYG_STATUS_RESTORE_PEND,
             format("%s: no restore pending after the abort", label.c_str()));
  compare_entries(env, format("%s, aborted job %04x", label.c_str(), stopped.job_id),
                  stopped_first, opening_entries(image, stopped));

  // The next job runs the restore ahead of its own start template
  ryg::Descriptor next = pairing_job(env, pairing.job_entry, pairing.job_target);
  if (pairing.job_order == ryg::ORDER_DESCENDING) {
    next.order = ryg::ORDER_DESCENDING;
    next.start = 6;
  }
  const size_t next_first = env.bench.phy.entries.size();
  env.run(next);
  const PendingRestore pending{pairing.restored_target, kLevels[pairing.restored_entry].mode,
                               pairing.restored_entry};
  compare_entries(env, format("%s, job %04x", label.c_str(), next.job_id), next_first,
                  job_entries(image, next, &pending));
  env.expect(!(env.status() & RYG_STATUS_RESTORE_PEND),
             format("%s: a restore is pending after the next job", label.c_str()));

  env.bench.monitors.clear();
  for (int target = 0; target < kTargets; ++target) env.bench.dies[target].set_profile(env.profile);
}

void start_offsets(TestEnv& env) {
  env.start();
  env.profile = env.load_profile("vendor_a");
  env.mode = RYG_MODE_SLC;
  env.bench.dies.set_profile(env.profile);
  for (uint8_t command : kStartCommand) env.bench.phy.unmodelled_commands.insert(command);
  for (uint8_t command : kEndCommand) env.bench.phy.unmodelled_commands.insert(command);
}

// ----------------------------------------------------------------------------
// SLC level 0 in offset binary left pending, then MLC level 1 in two's
// complement on the same die
// ----------------------------------------------------------------------------
TestRegistration restore_start_template("restore_start_template", [](TestEnv& env) {
  start_offsets(env);
  run_pairing(env, {kOffsetBinary8, kTwos8, 0, 2, 0, 0, ryg::ORDER_ASCENDING});
});

// ----------------------------------------------------------------------------
// Every ordered pair of fields, across modes, levels, targets and orders
// ----------------------------------------------------------------------------
TestRegistration restore_start_template_pairs("restore_start_template_pairs", [](TestEnv& env) {
  start_offsets(env);
  const std::array<std::array<int, 2>, 4> entries = {{{0, 2}, {2, 0}, {1, 2}, {2, 1}}};
  int count = 0;
  for (int restored = 0; restored < kFieldCount; ++restored) {
    for (int job = 0; job < kFieldCount; ++job) {
      if (job == restored) continue;
      const auto& pair = entries[static_cast<size_t>(count % 4)];
      Pairing pairing;
      pairing.restored_field = restored;
      pairing.job_field = job;
      pairing.restored_entry = pair[0];
      pairing.job_entry = pair[1];
      pairing.restored_target = static_cast<int>(env.rng.range(0, kTargets - 1));
      pairing.job_target = pairing.restored_target;
      if ((count / 4) % 2 == 1)
        pairing.job_target += 1 + static_cast<int>(env.rng.range(0, kTargets - 2));
      pairing.job_target %= kTargets;
      pairing.job_order = count % 3 == 2 ? ryg::ORDER_DESCENDING : ryg::ORDER_ASCENDING;
      run_pairing(env, pairing);
      ++count;
    }
  }
});

}  // namespace
}  // namespace tb
