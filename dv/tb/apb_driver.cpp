// ============================================================================
// apb_driver.cpp
// APB4 master tasks for register access
// ============================================================================

#include "apb_driver.h"

namespace tb {

void ApbDriver::access(bool write, uint32_t address, uint32_t data, unsigned strobes) {
  // Setup phase
  out.psel = true;
  out.penable = false;
  out.pwrite = write;
  out.paddr = address;
  out.pwdata = write ? data : 0;
  out.pstrb = write ? strobes : 0;
  out.pprot = 0;
  tick_();

  // Access phase, held through wait states
  out.penable = true;
  uint64_t waits = 0;
  for (;;) {
    tick_();
    if (in_->pready) break;
    ++waits;
  }
  last_data_ = in_->prdata;
  last_error_ = in_->pslverr;
  last_wait_states = waits;
  if (waits > max_wait_states) max_wait_states = waits;
  ++accesses;
  out = ApbOut();
}

uint32_t ApbDriver::read(uint32_t address, bool* slverr) {
  access(false, address, 0, 0);
  if (slverr) *slverr = last_error_;
  return last_data_;
}

bool ApbDriver::write(uint32_t address, uint32_t data, unsigned strobes) {
  access(true, address, data, strobes);
  return last_error_;
}

}  // namespace tb
