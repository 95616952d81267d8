// ============================================================================
// test_env.cpp
// Test context, registry and common job steps
// ============================================================================

#include "test_env.h"

#include "ryg_rls_regs.h"

namespace tb {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

VendorProfile TestEnv::load_profile(const std::string& name) const {
  return VendorProfile::load(cases + "/" + name + ".prof");
}

void TestEnv::reset_block(int low_cycles) {
  bench.set_reset(true);
  bench.run(static_cast<uint64_t>(low_cycles));
  bench.set_reset(false);
  while (bench.in_reset() || !bench.rst_n()) bench.tick();
  bench.tick();
  sb.note_block_reset();
}

void TestEnv::start() {
  reset_block();
  sb.check_equal("ID", sb.read(RYG_ID), RYG_ID_VALUE);
  sb.check_equal("VERSION", sb.read(RYG_VERSION), RYG_VERSION_VALUE);
}

void TestEnv::configure(const std::string& profile_name, int cell_mode, int rotate) {
  profile = load_profile(profile_name);
  mode = cell_mode;
  bench.dies.set_profile(profile);
  sb.load_tables(build_tables(profile, cell_mode, rotate));
}

ryg::Descriptor TestEnv::descriptor() {
  ryg::Descriptor desc;
  desc.job_id = next_job_id++;
  desc.target = 0;
  desc.mode = static_cast<uint32_t>(mode);
  desc.level = 0;
  desc.order = ryg::ORDER_ASCENDING;
  desc.row = 0x000100 + 0x40 * desc.job_id;
  desc.start = profile.min_offset;
  desc.column = 0;
  desc.pages = 1;
  desc.row_stride = 1;
  desc.step = 1;
  desc.page_beats = 2324;
  desc.levels = static_cast<uint32_t>(profile.max_offset - profile.min_offset + 1);
  desc.repeat = 1;
  desc.valley_width = 1;
  desc.window_start = 0;
  desc.soft_step = 8;
  desc.bisect_target = 0;
  desc.result_base = result_area(desc.job_id);
  desc.ref_base = ref_area(desc.job_id);
  desc.ref_stride = 0x10000;
  return desc;
}

void TestEnv::write_class_maps(const ryg::Descriptor& desc) {
  Die& die = bench.dies[static_cast<int>(desc.target)];
  const int saved = die.sense_level();
  die.set_sense_level(level_index(static_cast<int>(desc.mode), static_cast<int>(desc.level)));
  for (uint32_t page = 0; page < desc.pages; ++page) {
    const uint32_t row = desc.page_row(page);
    bench.mem.write_block(desc.ref_base + static_cast<uint64_t>(page) * desc.ref_stride,
                          die.class_map(row, desc.column, static_cast<int>(desc.level),
                                        static_cast<int>(desc.page_beats)));
  }
  die.set_sense_level(saved);
}

JobReport TestEnv::run(const ryg::Descriptor& desc, const JobOptions& options) {
  sb.push(desc);
  return sb.finish(options);
}

bool TestEnv::wait_idle(uint64_t limit) {
  const uint64_t until = bench.cycle + limit;
  while (bench.cycle < until) {
    const uint32_t value = status();
    if (!(value & (RYG_STATUS_ENGINE_BUSY | RYG_STATUS_AXI_BUSY | RYG_STATUS_JOB_ACTIVE)) &&
        RYG_STATUS_DESC_COUNT(value) == 0)
      return true;
    bench.run(16);
  }
  return false;
}

}  // namespace tb
