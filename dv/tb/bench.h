// ============================================================================
// bench.h
// Clocked environment around the Verilated top
// ============================================================================

#ifndef BENCH_H
#define BENCH_H

#include <cstdint>
#include <functional>
#include <memory>
#include <vector>

#include "apb_driver.h"
#include "axi_memory.h"
#include "die_model.h"
#include "phy_model.h"
#include "tb_log.h"

class VerilatedContext;
class Vryg_rls_top;

namespace tb {

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed);
  ~Bench();

  void tick();
  void run(uint64_t cycles);
  // Runs until the predicate holds after a cycle; false when the limit hits
  bool run_until(const std::function<bool()>& done, uint64_t limit);

  // rst_n for the coming cycles
  void set_reset(bool asserted);
  bool in_reset() const { return in_reset_; }
  bool rst_n() const { return rst_n_; }

  uint64_t cycle = 0;
  uint64_t watchdog_cycle = 20000000;

  // The ready outputs must be high in the very first cycle out of reset. Off,
  // that cycle is not checked for them, so that a late ready fails only the
  // tests that look at reset exit.
  bool strict_reset_exit = false;
  ErrorLog errors;
  DieArray dies;
  PhyModel phy;
  AxiMemory mem;
  ApbIn apb_sampled;
  ApbDriver apb;

  // Called every cycle after the outputs of the cycle are sampled
  std::vector<std::function<void()>> monitors;

  // Outputs sampled in the latest cycle
  bool irq = false;
  bool phy_flush = false;
  bool phy_cmd_valid = false;

 private:
  void check_reset_ports();

  VerilatedContext* context_;
  std::unique_ptr<Vryg_rls_top> top_;
  bool rst_n_ = false;
  bool in_reset_ = true;
  bool settling_ = false;
  uint64_t cycles_since_release_ = 0;
  bool assertion_seen_ = false;
};

}  // namespace tb

#endif
