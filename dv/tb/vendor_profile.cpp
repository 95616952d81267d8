// ============================================================================
// vendor_profile.cpp
// Profile parsing, offset coding and table images
// ============================================================================

#include "vendor_profile.h"

#include <cstdlib>
#include <fstream>
#include <sstream>

#include "ryg_rls_regs.h"
#include "tb_log.h"

namespace tb {

// ----------------------------------------------------------------------------
// Parsing
// ----------------------------------------------------------------------------
namespace {

long parse_number(const std::string& text, const std::string& where) {
  char* end = nullptr;
  const long value = std::strtol(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0') throw TestAbort(where + ": not a number: " + text);
  return value;
}

}  // namespace

VendorProfile VendorProfile::load(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw TestAbort("cannot open vendor profile " + path);

  VendorProfile profile;
  std::string line;
  int line_number = 0;
  while (std::getline(file, line)) {
    ++line_number;
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream fields(line);
    std::string key, value, extra;
    if (!(fields >> key)) continue;
    const std::string where = path + ":" + std::to_string(line_number);
    if (!(fields >> value) || (fields >> extra)) throw TestAbort(where + ": expected key and value");

    if (key == "name") {
      profile.name = value;
    } else if (key == "encoding") {
      if (value == "twos") profile.encoding = kTwos;
      else if (value == "sign_magnitude") profile.encoding = kSignMagnitude;
      else if (value == "offset_binary") profile.encoding = kOffsetBinary;
      else throw TestAbort(where + ": unknown encoding " + value);
    } else if (key == "millivolts_per_code") {
      char* end = nullptr;
      profile.millivolts_per_code = std::strtod(value.c_str(), &end);
      if (*end != '\0' || profile.millivolts_per_code <= 0.0) throw TestAbort(where + ": bad value");
    } else {
      const long number = parse_number(value, where);
      if (key == "feature_cmd") profile.feature_cmd = static_cast<uint8_t>(number);
      else if (key == "feature_addr_base") profile.feature_addr_base = static_cast<uint8_t>(number);
      else if (key == "offset_param") profile.offset_param = static_cast<int>(number);
      else if (key == "param_fill") profile.param_fill = static_cast<uint8_t>(number);
      else if (key == "field_width") profile.field_width = static_cast<int>(number);
      else if (key == "bit_pos") profile.bit_pos = static_cast<int>(number);
      else if (key == "const_bits") profile.const_bits = static_cast<uint8_t>(number);
      else if (key == "min_offset") profile.min_offset = static_cast<int>(number);
      else if (key == "max_offset") profile.max_offset = static_cast<int>(number);
      else if (key == "polarity") profile.polarity = number != 0;
      else if (key == "read_cmd") profile.read_cmd = static_cast<uint8_t>(number);
      else if (key == "read_confirm") profile.read_confirm = static_cast<uint8_t>(number);
      else if (key == "t_read") profile.t_read = static_cast<int>(number);
      else if (key == "t_feat") profile.t_feat = static_cast<int>(number);
      else if (key == "status_cmd") profile.status_cmd = static_cast<uint8_t>(number);
      else if (key == "status_row_cmd") profile.status_row_cmd = static_cast<uint8_t>(number);
      else if (key == "column_cmd") profile.column_cmd = static_cast<uint8_t>(number);
      else if (key == "column_confirm") profile.column_confirm = static_cast<uint8_t>(number);
      else if (key == "status_ready") profile.status_ready = static_cast<uint8_t>(number);
      else if (key == "status_fail") profile.status_fail = static_cast<uint8_t>(number);
      else if (key == "levels_per_feature") profile.levels_per_feature = static_cast<int>(number);
      else throw TestAbort(where + ": unknown key " + key);
    }
  }

  if (profile.name.empty()) throw TestAbort(path + ": no name");
  if (profile.field_width < 1 || profile.field_width > 8 || profile.bit_pos < 0 ||
      profile.bit_pos + profile.field_width > 8 || profile.offset_param < 0 ||
      profile.offset_param > 3 || profile.min_offset > profile.max_offset)
    throw TestAbort(path + ": inconsistent offset field");
  if (profile.feature_addr_base + 25 > 0xFF) throw TestAbort(path + ": feature addresses overflow");
  if (profile.levels_per_feature < 1 || profile.levels_per_feature > 4)
    throw TestAbort(path + ": levels_per_feature must be 1 to 4");
  return profile;
}

uint8_t VendorProfile::feature_addr(int mode, int level) const {
  return static_cast<uint8_t>(feature_addr_base + level_base(mode) + level / levels_per_feature);
}

// ----------------------------------------------------------------------------
// Offset byte coding
// ----------------------------------------------------------------------------
uint8_t VendorProfile::encode(int offset) const {
  const unsigned width_mask = (1u << field_width) - 1u;
  unsigned field = 0;
  if (encoding == kTwos) {
    field = static_cast<unsigned>(offset) & width_mask;
  } else if (encoding == kSignMagnitude) {
    const unsigned magnitude = static_cast<unsigned>(offset < 0 ? -offset : offset);
    field = ((offset < 0 ? 1u : 0u) << (field_width - 1)) |
            (magnitude & ((1u << (field_width - 1)) - 1u));
  } else {
    field = static_cast<unsigned>(offset + (1 << (field_width - 1))) & width_mask;
  }
  return static_cast<uint8_t>((const_bits & ~mask()) | ((field << bit_pos) & mask()));
}

bool VendorProfile::decode(uint8_t byte, int& offset) const {
  if ((byte & ~mask() & 0xFF) != (const_bits & ~mask() & 0xFF)) return false;
  const int field = (byte & mask()) >> bit_pos;
  const int half = 1 << (field_width - 1);
  if (encoding == kTwos) {
    offset = field >= half ? field - 2 * half : field;
  } else if (encoding == kSignMagnitude) {
    const int magnitude = field & (half - 1);
    offset = (field & half) ? -magnitude : magnitude;
  } else {
    offset = field - half;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Table image
// ----------------------------------------------------------------------------
int mode_levels(int mode) {
  static const int kLevels[4] = {1, 3, 7, 15};
  return kLevels[mode & 3];
}

int level_base(int mode) {
  static const unsigned kBase[4] = {RYG_LEVEL_BASE_SLC, RYG_LEVEL_BASE_MLC, RYG_LEVEL_BASE_TLC,
                                    RYG_LEVEL_BASE_QLC};
  return static_cast<int>(kBase[mode & 3]);
}

int level_index(int mode, int level) { return level_base(mode) + level; }

void place_page_read(const VendorProfile& profile,
                     const std::function<void(unsigned, unsigned)>& place) {
  place(RYG_TPL_WAIT_RB, 0);
  place(RYG_TPL_CMD, profile.read_cmd);
  place(RYG_TPL_ADDR_COL, 0);
  place(RYG_TPL_ADDR_COL, 1);
  place(RYG_TPL_ADDR_ROW, 0);
  place(RYG_TPL_ADDR_ROW, 1);
  place(RYG_TPL_ADDR_ROW, 2);
  place(RYG_TPL_CMD, profile.read_confirm);
  place(RYG_TPL_WAIT_RB, 0);
  place(RYG_TPL_DOUT, 0);
  place(RYG_TPL_END, 0);
}

TableImage build_tables(const VendorProfile& profile, int mode, int rotate) {
  TableImage image;
  unsigned next = 0;
  auto place = [&](unsigned kind, unsigned arg) {
    image.templates[(next + static_cast<unsigned>(rotate)) % 128] = RYG_TPL(kind, arg);
    ++next;
  };
  auto here = [&]() { return (next + static_cast<unsigned>(rotate)) % 128; };

  // Job start and end
  const unsigned start_at = here();
  place(RYG_TPL_WAIT_RB, 0);
  place(RYG_TPL_TIMING, kStartMarker);
  place(RYG_TPL_END, 0);
  const unsigned end_at = here();
  place(RYG_TPL_WAIT_RB, 0);
  place(RYG_TPL_TIMING, kEndMarker);
  place(RYG_TPL_END, 0);
  image.mode_word[mode] = RYG_MODE_START(start_at) | RYG_MODE_END(end_at);

  // Page read, shared by every level
  const unsigned read_at = here();
  place_page_read(profile, place);

  // Level changes, one feature address per level
  for (int level = 0; level < mode_levels(mode); ++level) {
    const int index = level_index(mode, level);
    const unsigned change_at = here();
    place(RYG_TPL_CMD, profile.feature_cmd);
    place(RYG_TPL_ADDR, static_cast<unsigned>(profile.feature_addr_base + index));
    for (int param = 0; param < 4; ++param) {
      if (param == profile.offset_param) place(RYG_TPL_DIN_OFFSET, 0);
      else place(RYG_TPL_DIN, profile.param_fill);
    }
    place(RYG_TPL_END, 0);

    image.level_word0[index] = RYG_LW0_CHANGE_START(change_at) | RYG_LW0_READ_START(read_at) |
                               RYG_LW0_ENCODING(profile.encoding) |
                               RYG_LW0_FIELD_WIDTH(profile.field_width) |
                               RYG_LW0_BIT_POS(profile.bit_pos) |
                               (profile.polarity ? RYG_LW0_POLARITY : 0u);
    image.level_word1[index] = RYG_LW1_CONST_BITS(profile.const_bits) |
                               RYG_LW1_MIN_OFFSET(static_cast<unsigned>(profile.min_offset)) |
                               RYG_LW1_MAX_OFFSET(static_cast<unsigned>(profile.max_offset));
  }
  if (next > 128) throw TestAbort("templates of mode do not fit in the table");
  return image;
}

}  // namespace tb
