// =============================================================================
// ryg_llr_guards.sv
// LLR unit guards of the equivalence proofs
// =============================================================================

bind ryg_llr_valley ryg_mutant_guard #(
    .Width(3)
) u_guard_pad (
    .open (pad_active_q),
    .value(pad_count_q)
);
