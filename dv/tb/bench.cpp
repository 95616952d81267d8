// ============================================================================
// bench.cpp
// Clocked environment around the Verilated top
// ============================================================================

#include "bench.h"

#include "Vryg_rls_top.h"
#include "verilated.h"

namespace tb {

// The block stays in reset for the two cycles after the one where rst_n rises
constexpr uint64_t kSyncCycles = 2;

Bench::Bench(VerilatedContext* context, uint64_t seed)
    : dies(seed, &cycle, &errors),
      phy(seed, &dies, &cycle, &errors),
      mem(seed, &cycle, &errors),
      apb([this]() { tick(); }, &apb_sampled),
      context_(context),
      top_(new Vryg_rls_top(context, "top")) {
  context_->fatalOnError(false);

  // One clock edge with rst_n low before the first checked cycle. Flops
  // reset from the synchronized reset see no falling edge at time zero when
  // their reset net starts low, so the simulator leaves their random initial
  // value until a clock edge.
  // Checkers would sample the random state at that edge, before any reset has
  // reached them, so assertions are off for it.
  context_->assertOn(false);
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  context_->assertOn(true);
  context_->gotError(false);
  context_->gotFinish(false);
}

Bench::~Bench() { top_->final(); }

void Bench::set_reset(bool asserted) { rst_n_ = !asserted; }

void Bench::check_reset_ports() {
  const Vryg_rls_top& t = *top_;
  const unsigned long long now = static_cast<unsigned long long>(cycle);
  if (in_reset_) {
    const struct {
      const char* name;
      bool high;
    } ports[] = {{"apb_pready", t.apb_pready != 0},         {"phy_cmd_valid", t.phy_cmd_valid != 0},
                 {"phy_data_ready", t.phy_data_ready != 0}, {"axi_awvalid", t.axi_awvalid != 0},
                 {"axi_wvalid", t.axi_wvalid != 0},         {"axi_bready", t.axi_bready != 0},
                 {"axi_arvalid", t.axi_arvalid != 0},       {"axi_rready", t.axi_rready != 0},
                 {"irq", t.irq != 0}};
    for (const auto& port : ports)
      if (port.high) errors.add("reset", format("cycle %llu: %s high in reset", now, port.name));
    if (!t.phy_flush) errors.add("reset", format("cycle %llu: phy_flush low in reset", now));
  } else if (!settling_) {
    if (!t.phy_data_ready)
      errors.add("phy", format("cycle %llu: phy_data_ready low outside reset", now));
  }
}

void Bench::tick() {
  if (cycle >= watchdog_cycle)
    throw TestAbort(format("watchdog expired at cycle %llu", static_cast<unsigned long long>(cycle)));

  // Reset state of this cycle
  const bool rst_n_driven = rst_n_;
  if (!rst_n_driven) cycles_since_release_ = 0;
  in_reset_ = !rst_n_driven || cycles_since_release_ < kSyncCycles;
  settling_ = !strict_reset_exit && !in_reset_ && cycles_since_release_ == kSyncCycles;

  // Drive the inputs of this cycle
  PhyOut phy_out;
  phy.drive(phy_out);
  AxiOut axi_out;
  mem.drive(axi_out);

  Vryg_rls_top& t = *top_;
  t.rst_n = rst_n_driven;
  t.apb_psel = apb.out.psel;
  t.apb_penable = apb.out.penable;
  t.apb_pwrite = apb.out.pwrite;
  t.apb_paddr = static_cast<uint16_t>(apb.out.paddr);
  t.apb_pwdata = apb.out.pwdata;
  t.apb_pstrb = apb.out.pstrb;
  t.apb_pprot = apb.out.pprot;
  t.phy_cmd_ready = phy_out.cmd_ready;
  t.phy_data_valid = phy_out.data_valid;
  t.phy_data = phy_out.data;
  t.phy_data_last = phy_out.data_last;
  t.axi_awready = axi_out.awready;
  t.axi_wready = axi_out.wready;
  t.axi_bid = 0;
  t.axi_bresp = axi_out.bresp;
  t.axi_bvalid = axi_out.bvalid;
  t.axi_arready = axi_out.arready;
  t.axi_rid = 0;
  t.axi_rdata = axi_out.rdata;
  t.axi_rresp = axi_out.rresp;
  t.axi_rlast = axi_out.rlast;
  t.axi_rvalid = axi_out.rvalid;
  t.clk = 0;
  context_->time(10 * cycle);
  t.eval();

  // Sample the outputs of this cycle
  apb_sampled.prdata = t.apb_prdata;
  apb_sampled.pready = t.apb_pready;
  apb_sampled.pslverr = t.apb_pslverr;
  irq = t.irq;
  phy_flush = t.phy_flush;
  phy_cmd_valid = t.phy_cmd_valid;
  check_reset_ports();

  PhyIn phy_in;
  phy_in.cmd_valid = t.phy_cmd_valid;
  phy_in.cmd_entry = t.phy_cmd_entry;
  phy_in.flush = t.phy_flush;
  phy_in.data_ready = t.phy_data_ready;

  AxiIn axi_in;
  axi_in.awvalid = t.axi_awvalid;
  axi_in.awaddr = t.axi_awaddr;
  axi_in.awlen = t.axi_awlen;
  axi_in.awsize = t.axi_awsize;
  axi_in.awburst = t.axi_awburst;
  axi_in.awcache = t.axi_awcache;
  axi_in.awprot = t.axi_awprot;
  axi_in.awid = t.axi_awid;
  axi_in.wvalid = t.axi_wvalid;
  axi_in.wdata = t.axi_wdata;
  axi_in.wstrb = t.axi_wstrb;
  axi_in.wlast = t.axi_wlast;
  axi_in.bready = t.axi_bready;
  axi_in.arvalid = t.axi_arvalid;
  axi_in.araddr = t.axi_araddr;
  axi_in.arlen = t.axi_arlen;
  axi_in.arsize = t.axi_arsize;
  axi_in.arburst = t.axi_arburst;
  axi_in.arcache = t.axi_arcache;
  axi_in.arprot = t.axi_arprot;
  axi_in.arid = t.axi_arid;
  axi_in.rready = t.axi_rready;

  for (auto& monitor : monitors) monitor();

  // Clock edge
  phy.step(phy_in, in_reset_ || settling_);
  mem.step(axi_in, in_reset_ || settling_);
  t.clk = 1;
  context_->time(10 * cycle + 5);
  t.eval();
  dies.tick();
  ++cycle;
  if (rst_n_driven) ++cycles_since_release_;

  if (context_->gotError() && !assertion_seen_) {
    assertion_seen_ = true;
    errors.add("assertion", format("cycle %llu: a bound checker reported an error",
                                   static_cast<unsigned long long>(cycle)));
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t i = 0; i < limit; ++i) {
    tick();
    if (done()) return true;
  }
  return false;
}

}  // namespace tb
