// ============================================================================
// tests_modes.cpp
// Queued jobs across cell modes, orders and vendors
// ============================================================================

#include <vector>

#include "ryg_rls_regs.h"
#include "test_env.h"

namespace tb {
namespace {

struct QueuedJob {
  int mode;
  int level;
  uint32_t order;
  int vendor;       // index into the two profiles
  int target;
  int start;
  uint32_t step;
  uint32_t levels;
  uint32_t repeat;
};

// One table image for levels of several modes and two vendors: shared start
// and end templates, one page-read template per vendor and one level change
// per level used, each in its vendor's feature command, address and encoding
TableImage mixed_tables(const std::vector<QueuedJob>& jobs, const VendorProfile profiles[2],
                        int rotate) {
  TableImage image;
  unsigned next = 0;
  auto place = [&](unsigned kind, unsigned arg) {
    image.templates[(next + static_cast<unsigned>(rotate)) % 128] = RYG_TPL(kind, arg);
    ++next;
  };
  auto here = [&]() { return (next + static_cast<unsigned>(rotate)) % 128; };

  const unsigned start_at = here();
  place(RYG_TPL_WAIT_RB, 0);
  place(RYG_TPL_TIMING, kStartMarker);
  place(RYG_TPL_END, 0);
  const unsigned end_at = here();
  place(RYG_TPL_WAIT_RB, 0);
  place(RYG_TPL_TIMING, kEndMarker);
  place(RYG_TPL_END, 0);
  for (int mode = 0; mode < 4; ++mode)
    image.mode_word[mode] = RYG_MODE_START(start_at) | RYG_MODE_END(end_at);

  unsigned read_at[2] = {};
  for (int vendor = 0; vendor < 2; ++vendor) {
    const VendorProfile& profile = profiles[vendor];
    read_at[vendor] = here();
    place_page_read(profile, place);
  }

  for (const QueuedJob& job : jobs) {
    const VendorProfile& profile = profiles[job.vendor];
    const int index = level_index(job.mode, job.level);
    const unsigned change_at = here();
    place(RYG_TPL_CMD, profile.feature_cmd);
    place(RYG_TPL_ADDR, static_cast<unsigned>(profile.feature_addr_base + index));
    for (int param = 0; param < 4; ++param) {
      if (param == profile.offset_param) place(RYG_TPL_DIN_OFFSET, 0);
      else place(RYG_TPL_DIN, profile.param_fill);
    }
    place(RYG_TPL_END, 0);
    image.level_word0[index] = RYG_LW0_CHANGE_START(change_at) |
                               RYG_LW0_READ_START(read_at[job.vendor]) |
                               RYG_LW0_ENCODING(profile.encoding) |
                               RYG_LW0_FIELD_WIDTH(profile.field_width) |
                               RYG_LW0_BIT_POS(profile.bit_pos) |
                               (profile.polarity ? RYG_LW0_POLARITY : 0u);
    image.level_word1[index] = RYG_LW1_CONST_BITS(profile.const_bits) |
                               RYG_LW1_MIN_OFFSET(static_cast<unsigned>(profile.min_offset)) |
                               RYG_LW1_MAX_OFFSET(static_cast<unsigned>(profile.max_offset));
  }
  if (next > 128) throw TestAbort("test setup: mixed templates do not fit in the table");
  return image;
}

void run_round(TestEnv& env, const std::vector<QueuedJob>& jobs, const VendorProfile profiles[2],
               int rotate) {
  for (const QueuedJob& job : jobs) env.bench.dies[job.target].set_profile(profiles[job.vendor]);
  env.sb.load_tables(mixed_tables(jobs, profiles, rotate));

  std::vector<ryg::Descriptor> descs;
  for (const QueuedJob& job : jobs) {
    ryg::Descriptor desc = env.descriptor();
    desc.target = static_cast<uint32_t>(job.target);
    desc.mode = static_cast<uint32_t>(job.mode);
    desc.level = static_cast<uint32_t>(job.level);
    desc.order = job.order;
    desc.start = job.start;
    desc.step = job.step;
    desc.levels = job.levels;
    desc.repeat = job.repeat;
    desc.row = 0x3C0000 + 0x100 * desc.job_id;
    desc.column = 0x0010;
    desc.page_beats = 1024;
    desc.read_records = true;
    if (job.order == ryg::ORDER_BISECTING) {
      desc.pages = 2;
      desc.bisect_target = 1024 * 64 / 3;
    } else {
      desc.hist_dump = true;
    }
    env.expect(env.sb.model().descriptor_valid(desc, env.sb.level_entry(desc)),
               format("test setup: job %04x is not valid", desc.job_id));
    descs.push_back(desc);
  }

  // Every job queued at once, so each one follows the last without a pause
  for (const ryg::Descriptor& desc : descs) env.sb.push(desc);
  for (size_t k = 0; k < descs.size(); ++k) {
    const JobReport report = env.sb.finish();
    env.sb.check_equal(format("status of job %04x", descs[k].job_id),
                       RYG_COMP_STATUS(report.comp_lo), RYG_STATUS_OK);
    const int index = ryg::level_table_index(descs[k].mode, descs[k].level);
    env.sb.check_equal(format("die %u offset after job %04x", descs[k].target, descs[k].job_id),
                       static_cast<uint64_t>(static_cast<int64_t>(
                           env.bench.dies[static_cast<int>(descs[k].target)].applied_offset(index))),
                       0);
  }
  env.expect(!(env.status() & RYG_STATUS_RESTORE_PEND), "restore pending after the round");
}

// ----------------------------------------------------------------------------
// TLC descending, MLC ascending, SLC bisecting and QLC ascending back to back
// ----------------------------------------------------------------------------
TestRegistration modes_vendors_back_to_back("modes_vendors_back_to_back", [](TestEnv& env) {
  env.start();
  const VendorProfile profiles[2] = {env.load_profile("vendor_a"), env.load_profile("vendor_b")};
  env.profile = profiles[0];

  // Vendor A on targets 0 and 2, vendor B on 1 and 3
  const std::vector<QueuedJob> first = {
      {RYG_MODE_TLC, 3, ryg::ORDER_DESCENDING, 0, 0, 100, 5, 40, 1},
      {RYG_MODE_MLC, 1, ryg::ORDER_ASCENDING, 1, 1, -63, 3, 43, 2},
      {RYG_MODE_SLC, 0, ryg::ORDER_BISECTING, 0, 2, 0, 64, 1, 2},
      {RYG_MODE_QLC, 7, ryg::ORDER_ASCENDING, 1, 3, -40, 2, 41, 1},
  };
  run_round(env, first, profiles, 0);

  // The vendors swap levels and targets, and the templates wrap past entry 127
  const std::vector<QueuedJob> second = {
      {RYG_MODE_TLC, 3, ryg::ORDER_ASCENDING, 1, 1, -60, 4, 31, 1},
      {RYG_MODE_MLC, 1, ryg::ORDER_DESCENDING, 0, 0, 127, 3, 86, 1},
      {RYG_MODE_SLC, 0, ryg::ORDER_BISECTING, 1, 3, 10, 40, 1, 1},
      {RYG_MODE_QLC, 7, ryg::ORDER_DESCENDING, 0, 2, 50, 2, 51, 2},
  };
  run_round(env, second, profiles, 100);
});

}  // namespace
}  // namespace tb
