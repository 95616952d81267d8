// ============================================================================
// apb_driver.h
// APB4 master tasks for register access
// ============================================================================

#ifndef APB_DRIVER_H
#define APB_DRIVER_H

#include <cstdint>
#include <functional>

namespace tb {

struct ApbOut {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
  unsigned pprot = 0;
};

struct ApbIn {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
};

class ApbDriver {
 public:
  ApbDriver(std::function<void()> tick, const ApbIn* sampled) : tick_(tick), in_(sampled) {}

  // Each call runs the clock until the access completes. The result of a read
  // and the error flag are taken in the cycle where pready is high.
  uint32_t read(uint32_t address, bool* slverr = nullptr);
  bool write(uint32_t address, uint32_t data, unsigned strobes = 0xF);

  ApbOut out;
  uint64_t accesses = 0;
  uint64_t max_wait_states = 0;
  uint64_t last_wait_states = 0;

 private:
  void access(bool write, uint32_t address, uint32_t data, unsigned strobes);

  std::function<void()> tick_;
  const ApbIn* in_;
  uint32_t last_data_ = 0;
  bool last_error_ = false;
};

}  // namespace tb

#endif
