`verilator_config
// =============================================================================
// checkers.vlt
// Lint waivers of the bound assertion checkers
// =============================================================================

// The checkers sample the synchronized reset in disable iff, which the lint
// takes for synchronous use of a reset that the design flops asynchronously.
lint_off -rule SYNCASYNCNET
