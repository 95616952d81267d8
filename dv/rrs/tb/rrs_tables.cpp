// ============================================================================
// rrs_tables.cpp
// Sequencer command tables built from a vendor profile
// ============================================================================

#include "rrs_tables.h"

#include "ryg_rrs_regs.h"
#include "tb_log.h"

namespace tb::rrs {

RrsTables build_rrs_tables(const VendorProfile& profile, const TableOptions& options) {
  RrsTables tables;
  int next = 0;
  auto here = [&]() { return (next + options.rotate) % 128; };
  auto place = [&](unsigned kind, unsigned arg) {
    if (next >= 128) throw TestAbort("sequencer templates do not fit in 128 entries");
    tables.templates[static_cast<size_t>(here())] = RYG_RRS_TPL(kind, arg);
    ++next;
  };

  // Status poll
  tables.poll_start = here();
  if (options.status_with_row) {
    place(RYG_RRS_TPL_CMD, profile.status_row_cmd);
    for (unsigned byte = 0; byte < 3; ++byte) place(RYG_RRS_TPL_ADDR_ROW, byte);
  } else {
    place(RYG_RRS_TPL_CMD, profile.status_cmd);
  }
  place(RYG_RRS_TPL_DOUT, 0);
  place(RYG_RRS_TPL_END, 0);

  // Array read, shared by every mode
  const int read_at = here();
  place(RYG_RRS_TPL_CMD, profile.read_cmd);
  place(RYG_RRS_TPL_ADDR_COL, 0);
  place(RYG_RRS_TPL_ADDR_COL, 1);
  for (unsigned byte = 0; byte < 3; ++byte) place(RYG_RRS_TPL_ADDR_ROW, byte);
  place(RYG_RRS_TPL_CMD, profile.read_confirm);
  place(RYG_RRS_TPL_END, 0);

  // Column data-out
  const int dout_at = here();
  place(RYG_RRS_TPL_CMD, profile.column_cmd);
  place(RYG_RRS_TPL_ADDR_COL, 0);
  place(RYG_RRS_TPL_ADDR_COL, 1);
  for (unsigned byte = 0; byte < 3; ++byte) place(RYG_RRS_TPL_ADDR_ROW, byte);
  place(RYG_RRS_TPL_CMD, profile.column_confirm);
  place(RYG_RRS_TPL_WAIT, static_cast<unsigned>(options.dout_wait));
  place(RYG_RRS_TPL_DOUT, 0);
  place(RYG_RRS_TPL_END, 0);

  for (int mode = 0; mode < 4; ++mode)
    tables.mode_word[static_cast<size_t>(mode)] =
        RYG_RRS_MODE_READ_START(read_at) | RYG_RRS_MODE_DOUT_START(dout_at);

  // Level changes, one template a feature. A feature of several levels names
  // each level with DIN_LEVEL, because the named level of DIN_OFFSET follows
  // the request's mask when the feature holds more than one level.
  const int per_feature = profile.levels_per_feature;
  for (int mode = 0; mode < 4; ++mode) {
    if (!((options.modes >> mode) & 1)) continue;
    const int levels = mode_levels(mode);
    for (int first = 0; first < levels; first += per_feature) {
      const int change_at = here();
      place(RYG_RRS_TPL_CMD, profile.feature_cmd);
      place(RYG_RRS_TPL_ADDR, profile.feature_addr(mode, first));
      for (int param = 0; param < 4; ++param) {
        const int level = first + param;
        const bool holds = per_feature == 1 ? param == profile.offset_param
                                            : param < per_feature && level < levels;
        if (!holds) place(RYG_RRS_TPL_DIN, profile.param_fill);
        else if (per_feature == 1) place(RYG_RRS_TPL_DIN_OFFSET, 0);
        else place(RYG_RRS_TPL_DIN_LEVEL, static_cast<unsigned>(level));
      }
      place(RYG_RRS_TPL_WAIT, static_cast<unsigned>(profile.t_feat + 1));
      place(RYG_RRS_TPL_END, 0);

      for (int level = first; level < first + per_feature && level < levels; ++level) {
        const int index = level_index(mode, level);
        int low = profile.min_offset;
        int high = profile.max_offset;
        auto range = options.ranges.find(index);
        if (range != options.ranges.end()) {
          low = range->second.first;
          high = range->second.second;
        }
        tables.level_word0[static_cast<size_t>(index)] =
            RYG_RRS_LW0_CHANGE_START(change_at) | RYG_RRS_LW0_READ_START(read_at) |
            RYG_RRS_LW0_ENCODING(profile.encoding) |
            RYG_RRS_LW0_FIELD_WIDTH(profile.field_width) | RYG_RRS_LW0_BIT_POS(profile.bit_pos) |
            (profile.polarity ? RYG_RRS_LW0_POLARITY : 0u);
        tables.level_word1[static_cast<size_t>(index)] =
            RYG_RRS_LW1_CONST_BITS(profile.const_bits) |
            RYG_RRS_LW1_MIN_OFFSET(static_cast<unsigned>(low)) |
            RYG_RRS_LW1_MAX_OFFSET(static_cast<unsigned>(high));
      }
    }
  }
  tables.templates_used = next;
  return tables;
}

// ----------------------------------------------------------------------------
// Gray-coded pages
// ----------------------------------------------------------------------------
int gray_pages(int mode) { return (mode & 3) + 1; }

uint16_t gray_page_mask(int mode, int page) {
  static const uint16_t kMasks[4][4] = {
      {0x0001, 0, 0, 0},
      {0x0002, 0x0005, 0, 0},
      {0x0008, 0x0022, 0x0055, 0},
      {0x0080, 0x0808, 0x2222, 0x5555},
  };
  return kMasks[mode & 3][page & 3];
}

}  // namespace tb::rrs
