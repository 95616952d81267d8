// =============================================================================
// ryg_reset_sync.sv
// Asynchronous assert, synchronous release reset
// =============================================================================

module ryg_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic [Stages-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= {sync_chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_n_sync = sync_chain_q[Stages-1];

endmodule
