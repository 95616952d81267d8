// =============================================================================
// ryg_rrs_levels_guards.sv
// Level unit guards of the equivalence proofs
// =============================================================================

bind ryg_rrs_levels ryg_mutant_guard #(
    .Width($bits(sum_s2_q))
) u_guard_sum (
    .open (calc_s2_q),
    .value(sum_s2_q)
);
