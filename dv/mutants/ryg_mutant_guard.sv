// =============================================================================
// ryg_mutant_guard.sv
// Register value while its readers can see it
// =============================================================================

module ryg_mutant_guard #(
    parameter int unsigned Width = 1
) (
    input logic             open,
    input logic [Width-1:0] value
);

  // Kept for the equivalence proofs, which compare it between the two copies
  (* keep *) logic [Width-1:0] seen;

  assign seen = open ? value : '0;

endmodule
