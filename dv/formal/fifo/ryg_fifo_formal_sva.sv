// =============================================================================
// ryg_fifo_formal_sva.sv
// Concurrent assertions of the FIFO proof
// =============================================================================

module ryg_fifo_formal_sva #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 3,
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clear,
    input logic                 push_ready,
    input logic                 pop_valid,
    input logic                 pop_ready,
    input logic [    Width-1:0] pop_data,
    input logic [CountBits-1:0] count,
    input logic [CountBits-1:0] model_count_q,
    input logic                 tracking_q,
    input logic                 tracked_head,
    input logic [    Width-1:0] tracked_data_q,
    input logic [CountBits-1:0] ahead_q,
    input logic [  PtrBits-1:0] write_ptr,
    input logic [  PtrBits-1:0] read_ptr,
    input logic [CountBits-1:0] count_q,
    input logic [  PtrBits-1:0] ptr_next,
    input logic [    Width-1:0] tracked_entry
);

  // ---------------------------------------------------------------------------
  // Occupancy and handshakes
  // ---------------------------------------------------------------------------
  p_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_q);

  p_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_ready == (model_count_q != CountBits'(Depth)));

  p_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (model_count_q != '0));

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  p_tracked_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracked_head && pop_valid |-> pop_data == tracked_data_q);

  p_tracked_present :
  assert property (@(posedge clk) disable iff (!rst_n) tracking_q |-> ahead_q < model_count_q);

  p_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready && !clear |=> pop_valid && $stable(
      pop_data
  ));

  // ---------------------------------------------------------------------------
  // Inductive lemmas
  // ---------------------------------------------------------------------------
  l_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) <= int'(Depth));

  l_read_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) int'(read_ptr) < int'(Depth));

  l_write_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) write_ptr == ptr_next);

  l_tracked_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracking_q |-> tracked_entry == tracked_data_q);

endmodule

bind ryg_fifo_formal ryg_fifo_formal_sva #(
    .Width(Width),
    .Depth(Depth)
) u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .push_ready    (push_ready),
    .pop_valid     (pop_valid),
    .pop_ready     (pop_ready),
    .pop_data      (pop_data),
    .count         (count),
    .model_count_q (model_count_q),
    .tracking_q    (tracking_q),
    .tracked_head  (tracked_head),
    .tracked_data_q(tracked_data_q),
    .ahead_q       (ahead_q),
    .write_ptr     (write_ptr),
    .read_ptr      (read_ptr),
    .count_q       (count_q),
    .ptr_next      (ptr_next),
    .tracked_entry (tracked_entry)
);
