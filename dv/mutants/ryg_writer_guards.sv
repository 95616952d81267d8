// =============================================================================
// ryg_writer_guards.sv
// Result writer guards of the equivalence proofs
// =============================================================================

bind ryg_writer_records ryg_mutant_guard #(
    .Width(AxiAddrBits)
) u_guard_addr (
    .open (state_q != RecordIdle),
    .value(record_addr_q)
);
