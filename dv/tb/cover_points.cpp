// ============================================================================
// cover_points.cpp
// Coverage database write at the end of a run
// ============================================================================

#include "cover_points.h"

#include "verilated.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// The harness owns the simulation context and ends it without writing the
// coverage database, so the coverage build writes it from the model's final
// block, while the context still holds the counts.
extern "C" void ryg_cover_write() {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
}
