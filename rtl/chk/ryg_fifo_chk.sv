// =============================================================================
// ryg_fifo_chk.sv
// Occupancy and handshake checks of the FIFO wrapper
// =============================================================================

module ryg_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 push_valid,
    input logic                 push_ready,
    input logic                 pop_valid,
    input logic                 pop_ready,
    input logic [    Width-1:0] pop_data,
    input logic [CountBits-1:0] count
);

  // Occupancy bounds
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountBits'(Depth));

  a_empty_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !pop_valid);

  a_full_no_push :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count == CountBits'(Depth)) |-> !push_ready);

  // Occupancy follows the handshakes
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == $past(
      count
  ) + CountBits'($past(
      push_valid && push_ready
  )) - CountBits'($past(
      pop_valid && pop_ready
  )));

  // Head entry holds until it is taken
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_valid && !pop_ready && !clear) |=> pop_valid && $stable(
      pop_data
  ));

endmodule

bind ryg_fifo ryg_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
