// ============================================================================
// rrs_tables.h
// Sequencer command tables built from a vendor profile
// ============================================================================

#ifndef RRS_TABLES_H
#define RRS_TABLES_H

#include <array>
#include <cstdint>
#include <map>
#include <utility>

#include "vendor_profile.h"

namespace tb::rrs {

struct TableOptions {
  unsigned modes = 0x7;         // cell modes whose level changes are placed
  bool status_with_row = true;  // 78h and the row, else 70h alone
  int dout_wait = 4;            // cycles between E0h and the DOUT
  int rotate = 0;               // template entry of the first template
  // Level ranges that differ from the profile, by level table entry
  std::map<int, std::pair<int, int>> ranges;
};

struct RrsTables {
  std::array<uint32_t, 26> level_word0{};
  std::array<uint32_t, 26> level_word1{};
  std::array<uint32_t, 4> mode_word{};
  std::array<uint32_t, 128> templates{};
  int poll_start = 0;
  int templates_used = 0;
};

// Poll 78h-row-DOUT, array read 00h-address-30h, data-out
// 06h-address-E0h-WAIT-DOUT and one level change a feature, each feature
// followed by a WAIT that covers tFEAT because the read flow has no WAIT_RB
RrsTables build_rrs_tables(const VendorProfile& profile, const TableOptions& options);

// Level mask of page p of a Gray-coded wordline, lower page first
uint16_t gray_page_mask(int mode, int page);
int gray_pages(int mode);

}  // namespace tb::rrs

#endif
