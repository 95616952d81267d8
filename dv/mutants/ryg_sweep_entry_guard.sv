// =============================================================================
// ryg_sweep_entry_guard.sv
// Sweep level entry once loaded, with its readers' invariant
// =============================================================================

module ryg_sweep_entry_guard
  import ryg_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         level_load,
    input logic         run_state,
    input logic         check_busy,
    input logic         request_busy,
    input level_entry_t entry
);

  logic loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (level_load) begin
      loaded_q <= 1'b1;
    end
  end

  // Kept for the equivalence proof, which compares it between the two copies
  (* keep *) level_entry_t seen;

  assign seen = loaded_q ? entry : '0;

  // Every reader of the entry runs only after the first load
  always_comb begin
    if (rst_n) begin
      assert (loaded_q || !(run_state || check_busy || request_busy));
    end
  end

endmodule
