// =============================================================================
// ryg_fifo_formal.sv
// FIFO proof wrapper with tracked word
// =============================================================================

module ryg_fifo_formal #(
    parameter int unsigned Width = 4,
    parameter int unsigned Depth = 3,
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic             clear,
    input logic             push_valid,
    input logic [Width-1:0] push_data,
    input logic             pop_ready,
    input logic             track_request,

    // Observed for the testbench
    output logic             push_ready,
    output logic             pop_valid,
    output logic [Width-1:0] pop_data,
    output logic             tracked_pop
);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic [CountBits-1:0] count;

  ryg_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // ---------------------------------------------------------------------------
  // Occupancy model
  // ---------------------------------------------------------------------------
  logic [CountBits-1:0] model_count_q;
  logic                 model_push;
  logic                 model_pop;

  assign model_push = push_valid && (model_count_q != CountBits'(Depth));
  assign model_pop  = pop_ready && (model_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (clear) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CountBits'(model_push) - CountBits'(model_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  // One accepted word, chosen freely by track_request, is remembered with the
  // number of words ahead of it. It must leave exactly when that number has
  // drained, with its own data.
  logic                 tracking_q;
  logic [    Width-1:0] tracked_data_q;
  logic [CountBits-1:0] ahead_q;
  logic                 track_start;
  logic                 tracked_head;

  assign track_start  = track_request && model_push && !tracking_q && !clear;
  assign tracked_head = tracking_q && (ahead_q == '0);
  assign tracked_pop  = tracked_head && model_pop && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (clear) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
      ahead_q    <= model_count_q - CountBits'(model_pop);
    end else if (tracking_q && model_pop) begin
      tracking_q <= !tracked_head;
      ahead_q    <= ahead_q - CountBits'(!tracked_head);
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_data_q <= push_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic             past_valid_q;
  logic             past_hold_q;
  logic [Width-1:0] past_pop_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      past_hold_q  <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      past_hold_q  <= pop_valid && !pop_ready && !clear;
    end
  end

  always_ff @(posedge clk) begin
    past_pop_data_q <= pop_data;
  end

  // ---------------------------------------------------------------------------
  // Internal state used by the inductive lemmas
  // ---------------------------------------------------------------------------
  logic [  PtrBits-1:0] write_ptr;
  logic [  PtrBits-1:0] read_ptr;
  logic [CountBits-1:0] count_q;
  logic [    PtrBits:0] ptr_sum;
  logic [  PtrBits-1:0] ptr_next;
  logic [    PtrBits:0] tracked_sum;
  logic [  PtrBits-1:0] tracked_slot;
  logic [    Width-1:0] tracked_entry;

  assign write_ptr = u_dut.write_ptr_q;
  assign read_ptr = u_dut.read_ptr_q;
  assign count_q = u_dut.count_q;
  assign ptr_sum = (PtrBits + 1)'(read_ptr) + (PtrBits + 1)'(count_q);
  assign ptr_next = (ptr_sum >= (PtrBits + 1)'(Depth)) ? PtrBits'(ptr_sum - (PtrBits + 1)'(Depth))
                                                       : PtrBits'(ptr_sum);
  assign tracked_sum = (PtrBits + 1)'(read_ptr) + (PtrBits + 1)'(ahead_q);
  assign tracked_slot = (tracked_sum >= (PtrBits + 1)'(Depth)) ?
      PtrBits'(tracked_sum - (PtrBits + 1)'(Depth)) : PtrBits'(tracked_sum);
  assign tracked_entry = u_dut.entry_q[tracked_slot];

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Occupancy and handshakes
      p_count : assert (count == model_count_q);
      p_push_ready : assert (push_ready == (model_count_q != CountBits'(Depth)));
      p_pop_valid : assert (pop_valid == (model_count_q != '0));

      // Data out equals data in, in order, exactly once
      p_tracked_head : assert (!(tracked_head && pop_valid) || (pop_data == tracked_data_q));
      p_tracked_present : assert (!tracking_q || (ahead_q < model_count_q));

      // Head holds until taken
      p_head_stable :
      assert (!(past_valid_q && past_hold_q) || (pop_valid && (pop_data == past_pop_data_q)));

      // Inductive lemmas on the storage
      l_count_bound : assert (int'(count_q) <= int'(Depth));
      l_read_ptr : assert (int'(read_ptr) < int'(Depth));
      l_write_ptr : assert (write_ptr == ptr_next);
      l_tracked_entry : assert (!tracking_q || (tracked_entry == tracked_data_q));
    end
  end
`endif

endmodule
