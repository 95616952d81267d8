`verilator_config
// =============================================================================
// waivers.vlt
// Lint waivers of the shipped design, each with its reason
// =============================================================================
