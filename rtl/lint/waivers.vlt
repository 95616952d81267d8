`verilator_config
// =============================================================================
// waivers.vlt
// Lint waivers of the shipped design, each with its reason
// =============================================================================

// Package constants serve every unit, and a single-unit build uses only some.
lint_off -rule UNUSEDPARAM -file "*rtl/ryg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rrs/ryg_rrs_pkg.sv"
