// ============================================================================
// rrs_env.cpp
// Test context, registry and common steps
// ============================================================================

#include "rrs_env.h"

#include "ryg_rrs_regs.h"

namespace tb::rrs {

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> registry;
  return registry;
}

// ----------------------------------------------------------------------------
// Reset and configuration
// ----------------------------------------------------------------------------
void RrsEnv::reset_block(int low_cycles) {
  bench.set_reset(true);
  bench.run(static_cast<uint64_t>(low_cycles));
  bench.set_reset(false);
  while (bench.in_reset() || !bench.rst_n()) bench.tick();
}

void RrsEnv::start(const Setup& chosen) {
  bench.decoder.slots = chosen.slots;
  reset_block();
  expect(read(RYG_RRS_ID) == RYG_RRS_ID_VALUE, "ID reads wrong");
  expect(read(RYG_RRS_VERSION) == RYG_RRS_VERSION_VALUE, "VERSION reads wrong");
}

uint32_t RrsEnv::read(uint32_t address) {
  bool slverr = false;
  const uint32_t value = bench.read(address, &slverr);
  if (slverr) bench.errors.add("apb", format("read of %04X refused", address));
  return value;
}

void RrsEnv::write(uint32_t address, uint32_t data) {
  if (bench.write(address, data))
    bench.errors.add("apb", format("write of %08X to %04X refused", data, address));
}

uint32_t RrsEnv::status() { return read(RYG_RRS_STATUS); }

void RrsEnv::set_tracked(int group, int level, int offset) {
  write(RYG_RRS_TRACKED(group, level), RYG_RRS_OFFSET(offset));
}

void RrsEnv::set_retry(int step, int level, int offset) {
  write(RYG_RRS_RETRY(step, level), RYG_RRS_OFFSET(offset));
}

void RrsEnv::set_llr_table(int table, int soft_step, int scale,
                           const std::array<int, 8>& values) {
  for (int region = 0; region < 8; ++region)
    write(RYG_RRS_LLR_TABLE(table, region), RYG_RRS_LLR_VALUE(values[static_cast<size_t>(region)]));
  write(RYG_RRS_LLR_CFG(table),
        RYG_RRS_LLR_CFG_SOFT_STEP(soft_step) | RYG_RRS_LLR_CFG_SCALE(scale));
}

void RrsEnv::configure(const Setup& chosen) {
  setup = chosen;
  profile = VendorProfile::load(cases + "/" + setup.profile + ".prof");
  if (setup.status_ready >= 0) profile.status_ready = static_cast<uint8_t>(setup.status_ready);
  if (setup.status_fail >= 0) profile.status_fail = static_cast<uint8_t>(setup.status_fail);
  bench.dies.set_profile(profile);
  bench.channel.set_profile(profile);
  if (bench.decoder.slots != setup.slots)
    throw TestAbort("the decoder's slot count is set by start(), before link-up");
  tables = build_rrs_tables(profile, setup.tables);

  // Command tables
  for (int index = 0; index < 128; ++index)
    write(RYG_RRS_TEMPLATE(index), tables.templates[static_cast<size_t>(index)]);
  for (int index = 0; index < 26; ++index) {
    write(RYG_RRS_LEVEL_W0(index), tables.level_word0[static_cast<size_t>(index)]);
    write(RYG_RRS_LEVEL_W1(index), tables.level_word1[static_cast<size_t>(index)]);
  }
  for (int mode = 0; mode < 4; ++mode)
    write(RYG_RRS_MODE(mode), tables.mode_word[static_cast<size_t>(mode)]);

  // Page types of every built mode, lower page first
  int type = 0;
  for (int mode = 0; mode < 4; ++mode)
    for (int page = 0; page < gray_pages(mode); ++page, ++type)
      if ((setup.tables.modes >> mode) & 1)
        write(RYG_RRS_PAGE_TYPE(type),
              RYG_RRS_PT_MODE(mode) | RYG_RRS_PT_LEVEL_MASK(gray_page_mask(mode, page)));

  // Timers and configuration
  const uint32_t poll_delay =
      setup.poll_delay != 0 ? setup.poll_delay : static_cast<uint32_t>(profile.t_read * 3 / 4);
  write(RYG_RRS_WATCHDOG, setup.watchdog);
  write(RYG_RRS_POLL_DELAY, poll_delay);
  write(RYG_RRS_POLL_INTERVAL, setup.poll_interval);
  write(RYG_RRS_POLL_LIMIT, setup.poll_limit);
  write(RYG_RRS_VERDICT_TIMEOUT, setup.verdict_timeout);
  write(RYG_RRS_HARD_LLR, static_cast<uint32_t>(setup.hard_llr));
  write(RYG_RRS_STATUS_BITS, RYG_RRS_STATUS_BITS_READY(profile.status_ready) |
                                 RYG_RRS_STATUS_BITS_FAIL(profile.status_fail));
  write(RYG_RRS_CFG, RYG_RRS_CFG_DIE_LAST(setup.die_last) |
                         (setup.history ? RYG_RRS_CFG_HISTORY : 0u) |
                         RYG_RRS_CFG_RETRY_STEPS(setup.retry_steps) |
                         RYG_RRS_CFG_RESTORE_MODES(setup.restore_modes) |
                         RYG_RRS_CFG_POLL_START(tables.poll_start));

  // Retry steps that walk every level away from the tracked value and back
  for (int step = 0; step < setup.retry_steps && step < 32; ++step)
    for (int level = 0; level < 15; ++level) {
      const int sign = (level + step) % 2 ? 1 : -1;
      set_retry(step, level, step == 0 ? 0 : sign * (2 + 3 * step));
    }

  // LLR tables in the RLS format, region 0 the lowest
  for (int table = 0; table < 4; ++table)
    set_llr_table(table, setup.soft_step + table, setup.llr_scale,
                  {1900 + 40 * table, 1300, 800, 350, -350, -800, -1300, -1900 - 40 * table});
}

// ----------------------------------------------------------------------------
// Requests
// ----------------------------------------------------------------------------
RrsRequest RrsEnv::request(int die, int page_type, int beats, int hard_limit, bool soft) {
  RrsRequest request;
  request.tag = next_tag++;
  request.die = die;
  request.row = next_row;
  next_row += 0x11;
  request.column = static_cast<uint32_t>(8 * rng.range(0, 2560 - beats));
  request.beats = beats;
  request.page_type = page_type;
  request.group = 0;
  request.llr_table = 0;
  request.hard_limit = hard_limit;
  request.soft_enable = soft;
  return request;
}

bool RrsEnv::drain(uint64_t limit) {
  const bool done = bench.run_until(
      [this]() { return bench.all_done() && bench.decoder.idle(); }, limit);
  if (!done) bench.errors.add("test", "requests did not drain");
  bench.run(32);
  return done;
}

const RrsCompletion* RrsEnv::expect_completion(const RrsRequest& request, int status,
                                               int attempts) {
  const RrsCompletion* got = bench.completion(request.tag);
  if (got == nullptr) {
    bench.errors.add("test", format("request tag %d has no completion", request.tag));
    return nullptr;
  }
  if (got->status != status)
    bench.errors.add("test", format("request tag %d completed with status %d, expected %d",
                                    request.tag, got->status, status));
  if (attempts >= 0 && got->attempts != attempts)
    bench.errors.add("test", format("request tag %d made %d attempts, expected %d", request.tag,
                                    got->attempts, attempts));
  return got;
}

bool RrsEnv::wait_idle(uint64_t limit) {
  const uint64_t until = bench.cycle + limit;
  while (bench.cycle < until) {
    if (!(status() & RYG_RRS_STATUS_BUSY)) return true;
    bench.run(16);
  }
  bench.errors.add("test", "STATUS.BUSY did not clear");
  return false;
}

void RrsEnv::run_until(const std::function<bool()>& done, uint64_t limit,
                       const std::string& what) {
  if (!bench.run_until(done, limit)) throw TestAbort("never reached: " + what);
}

void RrsEnv::restore(uint64_t limit) {
  bench.restoring = true;
  write(RYG_RRS_CMD, RYG_RRS_CMD_RESTORE);
  run_until(
      [&]() {
        return bench.cycle % 32 == 0 &&
               (read(RYG_RRS_IRQ_STATUS) & RYG_RRS_IRQ_RESTORE_DONE) != 0;
      },
      limit, "RESTORE_DONE");
  bench.restoring = false;
}

}  // namespace tb::rrs
