// =============================================================================
// ryg_fifo.sv
// Flop-based synchronous FIFO with valid/ready on both sides
// =============================================================================

module ryg_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic             push_valid,
    output logic             push_ready,
    input  logic [Width-1:0] push_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [Width-1:0] pop_data,

    output logic [CountBits-1:0] count
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic [    Width-1:0] entry_q     [Depth];
  logic [  PtrBits-1:0] write_ptr_q;
  logic [  PtrBits-1:0] read_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 push_fire;
  logic                 pop_fire;

  assign push_ready = (count_q != CountBits'(Depth));
  assign pop_valid  = (count_q != '0);
  assign pop_data   = entry_q[read_ptr_q];
  assign count      = count_q;

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_fire) begin
        write_ptr_q <= (write_ptr_q == PtrBits'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == PtrBits'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Storage, no reset needed because occupancy guards every read
  always_ff @(posedge clk) begin
    if (push_fire) begin
      entry_q[write_ptr_q] <= push_data;
    end
  end

endmodule
