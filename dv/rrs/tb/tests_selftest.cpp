// ============================================================================
// tests_selftest.cpp
// Die, channel checker and decoder models alone
// ============================================================================

#include <cstdio>

#include "rrs_channel.h"
#include "rrs_decoder.h"
#include "rrs_env.h"
#include "ryg_rrs_regs.h"

namespace tb::rrs {
namespace {

// Feeds entries to a die array through the PHY model, with no block
struct ModelRig {
  explicit ModelRig(const VendorProfile& profile)
      : dies(7, &cycle, &errors),
        phy(7, &dies, &cycle, &errors),
        channel(&cycle, &errors, &config) {
    dies.set_profile(profile);
    channel.set_profile(profile);
    config.poll_limit = 4;
  }

  void entry(unsigned kind, int die, unsigned arg) {
    PhyIn in;
    in.cmd_valid = true;
    in.cmd_entry = (kind << 18) | (static_cast<unsigned>(die) << 16) | arg;
    in.data_ready = true;
    for (int guard = 0; guard < 2000; ++guard) {
      PhyOut out;
      phy.drive(out);
      const size_t before = phy.entries.size();
      phy.step(in, false);
      dies.tick();
      ++cycle;
      if (phy.entries.size() != before) {
        channel.on_entry(phy.entries.back());
        break;
      }
      if (out.data_valid) channel.on_beat();
    }
    drain();
  }

  void drain() {
    PhyIn idle;
    idle.data_ready = true;
    while (phy.in_dout()) {
      PhyOut out;
      phy.drive(out);
      phy.step(idle, false);
      dies.tick();
      ++cycle;
    }
    for (; bursts < phy.bursts.size(); ++bursts) channel.on_burst_end(phy.bursts[bursts]);
  }

  void wait(int cycles) {
    for (int index = 0; index < cycles; ++index) {
      dies.tick();
      ++cycle;
    }
  }

  void command(int die, uint8_t byte) { entry(RYG_RRS_PHY_CMD, die, byte); }
  void address(int die, uint8_t byte) { entry(RYG_RRS_PHY_ADDR, die, byte); }

  void poll(int die, uint32_t row) {
    command(die, 0x78);
    for (int byte = 0; byte < 3; ++byte) address(die, static_cast<uint8_t>(row >> (8 * byte)));
    entry(RYG_RRS_PHY_DOUT, die, 1);
  }

  void array_read(int die, uint32_t row, const VendorProfile& profile) {
    command(die, profile.read_cmd);
    address(die, 0);
    address(die, 0);
    for (int byte = 0; byte < 3; ++byte) address(die, static_cast<uint8_t>(row >> (8 * byte)));
    command(die, profile.read_confirm);
  }

  void data_out(int die, uint32_t row, int beats, const VendorProfile& profile) {
    command(die, profile.column_cmd);
    address(die, 0);
    address(die, 0);
    for (int byte = 0; byte < 3; ++byte) address(die, static_cast<uint8_t>(row >> (8 * byte)));
    command(die, profile.column_confirm);
    entry(RYG_RRS_PHY_DOUT, die, static_cast<unsigned>(beats));
  }

  uint64_t cycle = 0;
  ErrorLog errors;
  DieArray dies;
  PhyModel phy;
  RrsConfigImage config;
  ChannelChecker channel;
  size_t bursts = 0;
};

TestRegistration selftest("model_selftest", [](RrsEnv& env) {
  const VendorProfile profile = VendorProfile::load(env.cases + "/rrs_vendor_q.prof");
  auto check = [&env](bool condition, const std::string& message) {
    if (!condition) env.bench.errors.add("selftest", message);
  };
  env.bench.errors.stop_throwing();
  std::printf("selftest: the models' own errors printed below are provoked on purpose\n");

  // A clean read: poll an unknown die, read, poll until ready, data-out
  {
    ModelRig rig(profile);
    rig.errors.stop_throwing();
    rig.dies[0].set_row_page(0x123, {2, 0x0055});
    rig.poll(0, 0x123);
    rig.array_read(0, 0x123, profile);
    check(rig.dies[0].busy(), "die not busy after the array read");
    rig.poll(0, 0x123);
    check((rig.phy.bursts.back().beats[0] & 0xFF) == 0, "busy die shows ready");
    rig.wait(profile.t_read);
    rig.poll(0, 0x123);
    check((rig.phy.bursts.back().beats[0] & 0xFF) == profile.status_ready,
          "ready die shows a wrong status byte");
    rig.data_out(0, 0x123, 16, profile);
    check(rig.errors.count() == 0, "clean read sequence reported: " + rig.errors.first());

    // Sensing at offset 0 with no noise matches the written page
    Population quiet = Population::standard(2);
    quiet.read_noise_mv = 0.0;
    rig.dies[1].set_population(2, quiet);
    rig.dies[1].set_row_page(0x77, {2, 0x0022});
    rig.poll(1, 0x77);
    rig.array_read(1, 0x77, profile);
    rig.wait(profile.t_read);
    rig.poll(1, 0x77);
    rig.data_out(1, 0x77, 64, profile);
    const std::vector<uint64_t> written = rig.dies[1].written_page(0x77, 0, 64);
    int wrong = 0;
    for (size_t beat = 0; beat < written.size(); ++beat)
      wrong += __builtin_popcountll(written[beat] ^ rig.phy.bursts.back().beats.at(beat));
    check(wrong < 64 * 64 / 50, format("%d of 4096 cells differ from the written page", wrong));
  }

  // Ownership: a level change while another read holds the die
  {
    ModelRig rig(profile);
    rig.errors.stop_throwing();
    rig.dies[2].set_row_page(0x10, {1, 0x0002});
    rig.poll(2, 0x10);
    rig.array_read(2, 0x10, profile);
    rig.wait(profile.t_read);
    rig.command(2, profile.feature_cmd);
    check(rig.channel.violations == 1, "level change on an owned die not reported");
  }

  // Reads of a die of unknown state, and a data-out before a ready poll
  {
    ModelRig rig(profile);
    rig.errors.stop_throwing();
    rig.dies[3].set_row_page(0x20, {0, 0x0001});
    rig.array_read(3, 0x20, profile);
    check(rig.channel.violations == 1, "array read of an unknown die not reported");
    rig.data_out(3, 0x20, 4, profile);
    check(rig.channel.violations >= 2, "data-out before a ready poll not reported");
  }

  // A feature of four levels sets each level from its parameter
  {
    ModelRig rig(profile);
    rig.errors.stop_throwing();
    const int mode = 3;
    rig.poll(0, 0x30);
    rig.command(0, profile.feature_cmd);
    rig.address(0, profile.feature_addr(mode, 4));
    for (int param = 0; param < 4; ++param)
      rig.entry(RYG_RRS_PHY_DIN, 0, profile.encode(10 * param - 15));
    for (int param = 0; param < 4; ++param)
      check(rig.dies[0].applied_offset(level_index(mode, 4 + param)) == 10 * param - 15,
            format("QLC level %d set to %d", 4 + param,
                   rig.dies[0].applied_offset(level_index(mode, 4 + param))));
    check(rig.errors.count() == 0, "feature write reported: " + rig.errors.first());

    // A column data-out of another row than the page register is an error
    rig.dies[0].set_row_page(0x30, {0, 0x0001});
    rig.wait(profile.t_feat + 1);
    rig.array_read(0, 0x30, profile);
    rig.wait(profile.t_read);
    rig.poll(0, 0x30);
    rig.data_out(0, 0x31, 2, profile);
    check(rig.errors.count() == 1, "data-out of the wrong row not reported");
  }

  // Decoder: a delivery with no credit is an error
  {
    uint64_t cycle = 0;
    ErrorLog errors;
    errors.stop_throwing();
    Decoder decoder(3, &cycle, &errors);
    DecoderIn in;
    in.in_reset = false;
    in.link_up = true;
    in.vrd_ready = true;
    in.llr_valid = true;
    in.llr_last = true;
    DecoderOut out;
    decoder.slots = 0;
    decoder.drive(out);
    decoder.step(in);
    check(errors.count() == 1, "delivery without a credit not reported");
  }
});

}  // namespace
}  // namespace tb::rrs
