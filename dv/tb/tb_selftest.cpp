// ============================================================================
// tb_selftest.cpp
// Checks of the die, PHY and memory models alone
// ============================================================================

#include <cstdio>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "die_model.h"
#include "phy_model.h"
#include "ryg_rls_regs.h"
#include "vendor_profile.h"

using namespace tb;

namespace {

int failures = 0;

void check(bool condition, const std::string& message) {
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", message.c_str());
  }
}

uint32_t entry(unsigned kind, int target, unsigned arg) {
  return (kind << 18) | (static_cast<unsigned>(target) << 16) | arg;
}

// Expands a template of the image the way the sequencer is specified to
void expand(const TableImage& image, unsigned start, int target, int offset, uint32_t row,
            int beats, const VendorProfile& profile, std::vector<uint32_t>& out) {
  for (unsigned index = start;; index = (index + 1) % 128) {
    const unsigned word = image.templates[index];
    const unsigned kind = (word >> 12) & 0xF;
    const unsigned arg = word & 0xFFF;
    if (kind == RYG_TPL_END || kind > RYG_TPL_DOUT) break;
    switch (kind) {
      case RYG_TPL_CMD: out.push_back(entry(RYG_PHY_CMD, target, arg & 0xFF)); break;
      case RYG_TPL_ADDR: out.push_back(entry(RYG_PHY_ADDR, target, arg & 0xFF)); break;
      case RYG_TPL_ADDR_COL: out.push_back(entry(RYG_PHY_ADDR, target, 0)); break;
      case RYG_TPL_ADDR_ROW:
        out.push_back(entry(RYG_PHY_ADDR, target, (arg & 3) == 3 ? 0 : (row >> (8 * (arg & 3))) & 0xFF));
        break;
      case RYG_TPL_DIN: out.push_back(entry(RYG_PHY_DIN, target, arg & 0xFF)); break;
      case RYG_TPL_DIN_OFFSET: out.push_back(entry(RYG_PHY_DIN, target, profile.encode(offset))); break;
      case RYG_TPL_WAIT: out.push_back(entry(RYG_PHY_WAIT, target, arg)); break;
      case RYG_TPL_WAIT_RB: out.push_back(entry(RYG_PHY_WAIT_RB, target, 0)); break;
      case RYG_TPL_TIMING: out.push_back(entry(RYG_PHY_TIMING, target, arg)); break;
      case RYG_TPL_DOUT: out.push_back(entry(RYG_PHY_DOUT, target, static_cast<unsigned>(beats))); break;
      default: break;
    }
  }
}

// ----------------------------------------------------------------------------
// Offset coding round trip
// ----------------------------------------------------------------------------
void check_coding(const std::string& cases) {
  for (const char* name : {"vendor_a", "vendor_b", "vendor_c"}) {
    const VendorProfile profile = VendorProfile::load(cases + "/" + name + ".prof");
    for (int offset = profile.min_offset; offset <= profile.max_offset; ++offset) {
      int decoded = 9999;
      const uint8_t byte = profile.encode(offset);
      check(profile.decode(byte, decoded) && decoded == offset,
            format("%s offset %d encodes to %02x and decodes to %d", name, offset, byte, decoded));
      check((byte & ~profile.mask() & 0xFF) == (profile.const_bits & ~profile.mask() & 0xFF),
            format("%s offset %d loses the constant bits", name, offset));
    }
  }

  // Worked examples of the offset byte formula
  VendorProfile sign;
  sign.encoding = kSignMagnitude;
  sign.field_width = 7;
  sign.bit_pos = 1;
  sign.const_bits = 0x01;
  check(sign.encode(-5) == ((0x40 | 5) << 1 | 1), "sign-magnitude -5");
  VendorProfile binary;
  binary.encoding = kOffsetBinary;
  binary.field_width = 6;
  binary.bit_pos = 1;
  binary.const_bits = 0x81;
  check(binary.encode(-32) == 0x81 && binary.encode(31) == (0x81 | (63 << 1)), "offset binary ends");
}

// ----------------------------------------------------------------------------
// PHY and die through a level change and a page read
// ----------------------------------------------------------------------------
void check_read(const std::string& cases, const char* name, int mode, int level, int offset) {
  uint64_t cycle = 0;
  ErrorLog errors;
  DieArray dies(7, &cycle, &errors);
  PhyModel phy(7, &dies, &cycle, &errors);
  const VendorProfile profile = VendorProfile::load(cases + "/" + name + ".prof");
  dies.set_profile(profile);
  const TableImage image = build_tables(profile, mode, 100);
  const int index = level_index(mode, level);
  const int target = 2;
  const uint32_t row = 0x012345;
  const int beats = 40;
  dies[target].set_sense_level(index);

  std::vector<uint32_t> script;
  expand(image, image.level_word0[index] & 0x7F, target, offset, row, beats, profile, script);
  expand(image, (image.level_word0[index] >> 8) & 0x7F, target, offset, row, beats, profile, script);

  size_t next = 0;
  for (int step = 0; step < 2000 && (next < script.size() || phy.busy()); ++step) {
    PhyOut out;
    phy.drive(out);
    PhyIn in;
    in.cmd_valid = next < script.size();
    in.cmd_entry = in.cmd_valid ? script[next] : 0;
    in.data_ready = true;
    phy.step(in, false);
    if (in.cmd_valid && out.cmd_ready) ++next;
    dies.tick();
    ++cycle;
  }

  check(errors.count() == 0, format("%s: %zu model errors", name, errors.count()));
  check(dies.reads.size() == 1 && dies.reads[0].offset == offset && dies.reads[0].row == row,
        format("%s: read at offset %d not applied", name, offset));
  check(phy.bursts.size() == 1 && phy.bursts[0].complete &&
            phy.bursts[0].beats.size() == static_cast<size_t>(beats),
        format("%s: burst incomplete", name));
  check(phy.stall_cycles == 0, "no stall with data_ready high");
}

// ----------------------------------------------------------------------------
// Memory slave
// ----------------------------------------------------------------------------
void check_memory() {
  uint64_t cycle = 0;
  ErrorLog errors;
  AxiMemory mem(3, &cycle, &errors);
  mem.write(0x2000, 0x1111);
  mem.write(0x2008, 0x2222);

  AxiIn in;
  in.bready = in.rready = true;
  bool aw_done = false, w_done = false, ar_done = false, b_seen = false;
  std::vector<uint64_t> read_back;
  int w_beat = 0;
  for (int step = 0; step < 200; ++step) {
    AxiOut out;
    mem.drive(out);
    in.awvalid = !aw_done;
    in.awaddr = 0x3000;
    in.awlen = 1;
    in.awsize = 3;
    in.awburst = 1;
    in.awcache = 3;
    in.wvalid = !w_done;
    in.wdata = 0xA0 + static_cast<uint64_t>(w_beat);
    in.wstrb = 0xFF;
    in.wlast = w_beat == 1;
    in.arvalid = !ar_done;
    in.araddr = 0x2000;
    in.arlen = 1;
    in.arsize = 3;
    in.arburst = 1;
    in.arcache = 3;
    mem.step(in, false);
    if (in.awvalid && out.awready) aw_done = true;
    if (in.wvalid && out.wready && ++w_beat == 2) w_done = true;
    if (in.arvalid && out.arready) ar_done = true;
    if (out.bvalid) b_seen = true;
    if (out.rvalid) read_back.push_back(out.rdata);
    ++cycle;
  }
  check(errors.count() == 0, "memory protocol errors");
  check(b_seen && mem.read(0x3000) == 0xA0 && mem.read(0x3008) == 0xA1, "write burst");
  check(read_back.size() == 2 && read_back[0] == 0x1111 && read_back[1] == 0x2222, "read burst");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string cases = argc > 1 ? argv[1] : "dv/tests/cases";
  try {
    check_coding(cases);
    check_read(cases, "vendor_a", 0, 0, -128);
    check_read(cases, "vendor_a", 1, 2, 127);
    check_read(cases, "vendor_b", 2, 6, -63);
    check_read(cases, "vendor_b", 3, 14, 17);
    check_read(cases, "vendor_c", 3, 0, -32);
    check_memory();
  } catch (const TestAbort& abort) {
    std::printf("FAIL %s\n", abort.what());
    ++failures;
  }
  std::printf("tb self-test %s, %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
