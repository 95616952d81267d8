// =============================================================================
// ryg_delta_class_fetch.sv
// Class map reads ahead of the cell stage
// =============================================================================

module ryg_delta_class_fetch
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Bursts
    input slot_t [SlotCount-1:0] slots,
    input logic  [  TagBits-1:0] next_tag,
    input logic                  burst_start,
    input logic                  start_classify,
    input logic                  start_buffer,

    // Class map read port of the fetch unit
    output logic                     dlt_fetch_class_read_valid,
    output logic                     dlt_fetch_class_read_buffer,
    output logic [PairIndexBits-1:0] dlt_fetch_class_read_addr,
    input  logic [ClassWordBits-1:0] fetch_dlt_class_read_data,

    // Prefetched words, oldest first
    output logic         head_valid,
    output class_entry_t head,
    input  logic         pop,

    // Status
    output logic fifo_overflow
);

  localparam int unsigned CountBits = $clog2(ClassFifoDepth + 1);

  // ---------------------------------------------------------------------------
  // Request pointer
  // ---------------------------------------------------------------------------
  logic         [      TagBits-1:0] read_tag_q;
  logic         [PairIndexBits-1:0] read_pair_q;
  logic                             request_q;
  logic                             request_buffer_q;
  logic         [      TagBits-1:0] request_tag_q;
  logic         [PairIndexBits-1:0] request_pair_q;
  logic         [              1:0] pipe_valid_q;
  logic         [      TagBits-1:0] pipe_tag_q       [2];
  logic         [PairIndexBits-1:0] pipe_pair_q      [2];

  // verilator lint_off UNUSEDSIGNAL
  // The prefetch needs only the tag, length, class flag and buffer of a burst
  slot_t                            read_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic                             known;
  logic         [  PairIndexBits:0] pair_limit;
  logic                             advance;
  logic                             room;
  logic                             from_slot;
  logic                             from_start;
  logic                             issue;
  logic                             issue_buffer;
  logic                             push_ready;
  logic         [    CountBits-1:0] fifo_count;
  class_entry_t                     push_entry;

  assign read_slot = slots[read_tag_q[0]];
  assign known = read_slot.valid && (read_slot.tag == read_tag_q);
  assign pair_limit = (PairIndexBits + 1)'((read_slot.beats + 1'b1) >> 1);
  assign advance = known && (!read_slot.ctx.classify || ({1'b0, read_pair_q} >= pair_limit));
  assign room = (32'(fifo_count) + 32'(request_q) + 32'(pipe_valid_q[0]) +
                 32'(pipe_valid_q[1])) < ClassFifoDepth;

  // The first pair of a burst is requested in the cycle of its DOUT
  assign from_start = !known && burst_start && start_classify && (read_tag_q == next_tag) &&
      (read_pair_q == '0);
  assign from_slot = known && !advance;
  assign issue = (from_slot || from_start) && room;
  assign issue_buffer = from_start ? start_buffer : read_slot.ctx.page_index[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag_q       <= '0;
      read_pair_q      <= '0;
      request_q        <= 1'b0;
      request_buffer_q <= 1'b0;
      request_tag_q    <= '0;
      request_pair_q   <= '0;
      pipe_valid_q     <= '0;
      pipe_tag_q       <= '{default: '0};
      pipe_pair_q      <= '{default: '0};
    end else if (flush) begin
      read_tag_q   <= next_tag;
      read_pair_q  <= '0;
      request_q    <= 1'b0;
      pipe_valid_q <= '0;
    end else begin
      request_q       <= issue;
      pipe_valid_q[0] <= request_q;
      pipe_tag_q[0]   <= request_tag_q;
      pipe_pair_q[0]  <= request_pair_q;
      pipe_valid_q[1] <= pipe_valid_q[0];
      pipe_tag_q[1]   <= pipe_tag_q[0];
      pipe_pair_q[1]  <= pipe_pair_q[0];
      if (issue) begin
        request_buffer_q <= issue_buffer;
        request_tag_q    <= read_tag_q;
        request_pair_q   <= read_pair_q;
        read_pair_q      <= read_pair_q + 1'b1;
      end else if (advance) begin
        read_tag_q  <= read_tag_q + 1'b1;
        read_pair_q <= '0;
      end
    end
  end

  assign dlt_fetch_class_read_valid = request_q;
  assign dlt_fetch_class_read_buffer = request_buffer_q;
  assign dlt_fetch_class_read_addr = request_pair_q;

  // ---------------------------------------------------------------------------
  // Class word FIFO, data two cycles after the request
  // ---------------------------------------------------------------------------
  assign push_entry = '{
          tag: pipe_tag_q[1],
          pair: pipe_pair_q[1],
          word: fetch_dlt_class_read_data
      };

  ryg_fifo #(
      .Width($bits(class_entry_t)),
      .Depth(ClassFifoDepth)
  ) u_class_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_valid(pipe_valid_q[1]),
      .push_ready(push_ready),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head),
      .count     (fifo_count)
  );

  assign fifo_overflow = pipe_valid_q[1] && !push_ready;

endmodule
