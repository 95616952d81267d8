// =============================================================================
// ryg_rrs_soft_guards.sv
// Soft buffer guards of the equivalence proofs
// =============================================================================

bind ryg_rrs_soft_buf ryg_mutant_guard #(
    .Width($bits(s1_ctrl_q))
) u_guard_s1 (
    .open (s1_valid_q),
    .value(s1_ctrl_q)
);
