// =============================================================================
// ryg_delta_window.sv
// Window record buffers, their dump requests and readback
// =============================================================================

module ryg_delta_window
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Record writes from stage 2
    input logic          s2_window_valid,
    input window_write_t s2_window,

    // Buffer allocation on the first read of a page
    input  logic alloc,
    output logic alloc_buffer,
    output logic current_buffer,
    output logic next_free,

    // End of read
    input logic                   dump_push,
    input logic                   dump_buffer,
    input logic [AxiAddrBits-1:0] dump_addr,

    // Result writer
    output logic                      dlt_wr_window_valid,
    input  logic                      wr_dlt_window_ready,
    output logic                      dlt_wr_window_buffer,
    output logic [   AxiAddrBits-1:0] dlt_wr_window_addr,
    input  logic                      wr_dlt_window_done,
    input  logic                      wr_dlt_window_read_valid,
    input  logic                      wr_dlt_window_read_buffer,
    input  logic [WindowAddrBits-1:0] wr_dlt_window_read_addr,
    output logic [WindowWordBits-1:0] dlt_wr_window_read_data,

    // Status
    output logic request_idle,
    output logic [1:0] filling,
    output logic [1:0] dumping,
    output logic protocol_error
);

  // ---------------------------------------------------------------------------
  // Buffer ownership
  // ---------------------------------------------------------------------------
  logic      [              1:0] fill_q;
  logic      [              1:0] dump_q;
  logic                          next_q;
  logic                          current_q;
  logic                          order_valid;
  logic                          order_head;
  logic                          order_ready;
  logic                          request_ready;
  dump_req_t                     request_push;
  dump_req_t                     request_head;
  logic      [DumpCountBits-1:0] request_count;
  logic      [DumpCountBits-1:0] order_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q    <= '0;
      dump_q    <= '0;
      next_q    <= 1'b0;
      current_q <= 1'b0;
    end else begin
      if (alloc) begin
        next_q    <= !next_q;
        current_q <= next_q;
      end
      for (int b = 0; b < 2; b++) begin
        if (alloc && (next_q == 1'(b))) begin
          fill_q[b] <= 1'b1;
        end else if (flush) begin
          fill_q[b] <= 1'b0;
        end else if (dump_push && (dump_buffer == 1'(b))) begin
          fill_q[b] <= 1'b0;
        end
        if (dump_push && (dump_buffer == 1'(b))) begin
          dump_q[b] <= 1'b1;
        end else if (wr_dlt_window_done && order_valid && (order_head == 1'(b))) begin
          dump_q[b] <= 1'b0;
        end
      end
    end
  end

  assign alloc_buffer   = next_q;
  assign current_buffer = current_q;
  assign next_free      = !fill_q[next_q] && !dump_q[next_q];
  assign filling        = fill_q;
  assign dumping        = dump_q;

  // Dump requests to the writer, and the order in which dumps complete
  assign request_push   = '{buffer: dump_buffer, addr: dump_addr};

  ryg_fifo #(
      .Width($bits(dump_req_t)),
      .Depth(DumpFifoDepth)
  ) u_request_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(dump_push),
      .push_ready(request_ready),
      .push_data (request_push),
      .pop_valid (dlt_wr_window_valid),
      .pop_ready (wr_dlt_window_ready),
      .pop_data  (request_head),
      .count     (request_count)
  );

  ryg_fifo #(
      .Width(1),
      .Depth(DumpFifoDepth)
  ) u_order_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(dump_push),
      .push_ready(order_ready),
      .push_data (dump_buffer),
      .pop_valid (order_valid),
      .pop_ready (wr_dlt_window_done),
      .pop_data  (order_head),
      .count     (order_count)
  );

  assign dlt_wr_window_buffer = request_head.buffer;
  assign dlt_wr_window_addr   = request_head.addr;
  assign request_idle         = (request_count == '0);

  // ---------------------------------------------------------------------------
  // Record word of a beat
  // ---------------------------------------------------------------------------
  logic [WindowWordBits-1:0] write_data;
  logic [WindowWordBits-1:0] write_mask;

  always_comb begin
    for (int i = 0; i < BeatBits; i++) begin
      if (s2_window.whole) begin
        write_data[WindowRecBits*i+:WindowRecBits] = {
          1'b0, s2_window.conduct[i], s2_window.conduct[i] ? s2_window.level : '0
        };
        write_mask[WindowRecBits*i+:WindowRecBits] = '1;
      end else begin
        write_data[WindowRecBits*i+:WindowRecBits] = {1'b1, 1'b1, s2_window.level};
        write_mask[WindowRecBits*i+:WindowRecBits] = {
          s2_window.flip_write[i], {(LevelBits + 1) {s2_window.level_write[i]}}
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffers, written during the sweep and read by the writer after it
  // ---------------------------------------------------------------------------
  logic [               1:0][WindowWordBits-1:0] read_data;
  logic                                          read_pending_q;
  logic                                          read_buffer_q;
  logic [WindowWordBits-1:0]                     read_data_q;
  logic [               1:0]                     write_hit;
  logic [               1:0]                     read_hit;

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    assign write_hit[b] = s2_window_valid && (s2_window.buffer == 1'(b));
    assign read_hit[b]  = wr_dlt_window_read_valid && (wr_dlt_window_read_buffer == 1'(b));

    ryg_ram_1p #(
        .Depth(WindowBeats),
        .Width(WindowWordBits)
    ) u_window_ram (
        .clk       (clk),
        .enable    (write_hit[b] || read_hit[b]),
        .write     (write_hit[b]),
        .addr      (write_hit[b] ? s2_window.addr : wr_dlt_window_read_addr),
        .write_data(write_data),
        .write_mask(write_mask),
        .read_data (read_data[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_buffer_q  <= 1'b0;
    end else begin
      read_pending_q <= wr_dlt_window_read_valid;
      if (wr_dlt_window_read_valid) begin
        read_buffer_q <= wr_dlt_window_read_buffer;
      end
    end
  end

  // Only the bank select sits between the macro output and this register
  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      read_data_q <= read_data[read_buffer_q];
    end
  end

  assign dlt_wr_window_read_data = read_data_q;

  assign protocol_error = |(write_hit & read_hit) || (dump_push && !(request_ready && order_ready)) ||
      (wr_dlt_window_done && !order_valid) || (alloc && !next_free) ||
      (order_count < request_count);

endmodule
