// =============================================================================
// ryg_rrs_sched_guards.sv
// Scheduler guards of the equivalence proofs
// =============================================================================

// A die's fresh flag is read only while the die is known
bind ryg_rrs_sched_die ryg_mutant_guard #(
    .Width(DieCount)
) u_guard_fresh (
    .open (1'b1),
    .value(fresh_q & known_q)
);
