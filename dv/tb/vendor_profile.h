// ============================================================================
// vendor_profile.h
// Vendor read-offset feature profiles and command table images
// ============================================================================

#ifndef VENDOR_PROFILE_H
#define VENDOR_PROFILE_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace tb {

enum Encoding { kTwos = 0, kSignMagnitude = 1, kOffsetBinary = 2 };

struct VendorProfile {
  std::string name;
  uint8_t feature_cmd = 0xEF;
  uint8_t feature_addr_base = 0xA0;
  int offset_param = 0;
  uint8_t param_fill = 0x00;
  int encoding = kTwos;
  int field_width = 8;
  int bit_pos = 0;
  uint8_t const_bits = 0x00;
  int min_offset = -128;
  int max_offset = 127;
  bool polarity = false;
  uint8_t read_cmd = 0x00;
  uint8_t read_confirm = 0x30;
  int t_read = 40;
  int t_feat = 8;
  double millivolts_per_code = 10.0;

  // Status reads, column data-out and features of several levels
  uint8_t status_cmd = 0x70;
  uint8_t status_row_cmd = 0x78;
  uint8_t column_cmd = 0x06;
  uint8_t column_confirm = 0xE0;
  uint8_t status_ready = 0x40;
  uint8_t status_fail = 0x01;
  int levels_per_feature = 1;

  // Reads "key value" lines; throws TestAbort on any line it cannot parse
  static VendorProfile load(const std::string& path);

  uint8_t encode(int offset) const;
  // Decodes an offset byte; false when the constant bits do not match
  bool decode(uint8_t byte, int& offset) const;
  uint8_t mask() const { return static_cast<uint8_t>(((1u << field_width) - 1u) << bit_pos); }

  // Feature address of level l of a mode, and the parameter that holds it.
  // One level a feature keeps the feature at base plus the level index.
  uint8_t feature_addr(int mode, int level) const;
  int feature_param(int level) const {
    return levels_per_feature == 1 ? offset_param : level % levels_per_feature;
  }
};

// ----------------------------------------------------------------------------
// Command table image
// ----------------------------------------------------------------------------
constexpr unsigned kStartMarker = 0x0A5;
constexpr unsigned kEndMarker = 0x05A;

struct TableImage {
  uint32_t level_word0[26] = {};
  uint32_t level_word1[26] = {};
  uint32_t mode_word[4] = {};
  uint32_t templates[128] = {};
};

int mode_levels(int mode);
int level_base(int mode);
int level_index(int mode, int level);

// Page-read template of a profile, one entry a call of place(kind, arg). The
// leading WAIT_RB covers tFEAT of a level change just issued.
void place_page_read(const VendorProfile& profile,
                     const std::function<void(unsigned, unsigned)>& place);

// Templates for every level of one mode, shifted by rotate entries so that a
// template can be made to wrap past entry 127. Entries of other modes stay
// zero.
TableImage build_tables(const VendorProfile& profile, int mode, int rotate = 0);

}  // namespace tb

#endif
