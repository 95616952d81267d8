// =============================================================================
// ryg_delta_output.sv
// End of read: updates, records and completion pulses
// =============================================================================

module ryg_delta_output
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // End of read
    input logic         end_valid,
    input logic         end_error,
    // verilator lint_off UNUSEDSIGNAL
    // Tag and length of the finished burst are not needed here
    input slot_t        end_slot,
    // verilator lint_on UNUSEDSIGNAL
    input read_counts_t end_counts,

    // Sweep controller and registers
    output logic                     dlt_sweep_read_done,
    output logic [CellCountBits-1:0] dlt_sweep_conducting,
    output logic                     dlt_sweep_length_error,
    output logic                     dlt_regs_read_done,

    // Histogram updates
    output logic         dlt_hist_update_valid,
    input  logic         hist_dlt_update_ready,
    output hist_update_t dlt_hist_update,

    // Read records
    output logic         dlt_wr_record_valid,
    input  logic         wr_dlt_record_ready,
    output read_record_t dlt_wr_record,

    // Class map release
    output logic dlt_fetch_map_release,
    output logic dlt_fetch_map_release_buffer,

    // Window dump
    output logic                   dump_push,
    output logic                   dump_buffer,
    output logic [AxiAddrBits-1:0] dump_addr,

    // Queue levels
    output logic [UpdateCountBits-1:0] update_count,
    output logic [RecordCountBits-1:0] record_count,
    output logic                       queues_idle,
    output logic                       queue_overflow
);

  localparam logic [BinAddrBits-1:0] AboveBinCode = BinAddrBits'(AboveBin);

  // ---------------------------------------------------------------------------
  // What a finished read produces
  // ---------------------------------------------------------------------------
  read_ctx_t     ctx;
  logic          good;
  logic          failed;
  logic          update_push;
  logic          record_push;
  read_updates_t updates;
  read_record_t  record;

  assign ctx         = end_slot.ctx;
  assign good        = end_valid && !end_error && !flush;
  assign update_push = good && !ctx.bisect;
  assign record_push = good && ctx.records;
  assign dump_push   = good && ctx.window && !ctx.bisect && ctx.last_of_page;
  assign dump_buffer = end_slot.window_buffer;
  assign dump_addr   = ctx.page_addr;
  assign failed      = end_valid && end_error && !flush;

  // Offset o lands in bin o + 128, which flips the sign bit
  always_comb begin
    updates.binned_bin = {1'b0, end_slot.bin_level ^ 8'h80};
    updates.binned_a   = end_counts.binned_a;
    updates.binned_b   = end_counts.binned_b;
    updates.last_bin   = {1'b0, ctx.level ^ 8'h80};
    updates.last_a     = end_counts.last_a;
    updates.last_b     = end_counts.last_b;
    updates.above_a    = end_counts.above_a;
    updates.above_b    = end_counts.above_b;
    record.ctx         = ctx;
    record.counts      = end_counts;
  end

  // ---------------------------------------------------------------------------
  // Pulses
  // ---------------------------------------------------------------------------
  logic                     done_q;
  logic                     length_error_q;
  logic [CellCountBits-1:0] conducting_q;
  logic                     release_q;
  logic                     release_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q           <= 1'b0;
      length_error_q   <= 1'b0;
      conducting_q     <= '0;
      release_q        <= 1'b0;
      release_buffer_q <= 1'b0;
    end else begin
      done_q         <= good;
      length_error_q <= failed;
      release_q      <= good && ctx.classify && ctx.last_of_page;
      if (good) begin
        conducting_q     <= end_counts.conducting;
        release_buffer_q <= ctx.page_index[0];
      end
    end
  end

  assign dlt_sweep_read_done          = done_q;
  assign dlt_regs_read_done           = done_q;
  assign dlt_sweep_conducting         = conducting_q;
  assign dlt_sweep_length_error       = length_error_q;
  assign dlt_fetch_map_release        = release_q;
  assign dlt_fetch_map_release_buffer = release_buffer_q;

  // ---------------------------------------------------------------------------
  // Read records
  // ---------------------------------------------------------------------------
  logic record_ready;

  ryg_fifo #(
      .Width($bits(read_record_t)),
      .Depth(RecordFifoDepth)
  ) u_record_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(record_push),
      .push_ready(record_ready),
      .push_data (record),
      .pop_valid (dlt_wr_record_valid),
      .pop_ready (wr_dlt_record_ready),
      .pop_data  (dlt_wr_record),
      .count     (record_count)
  );

  // ---------------------------------------------------------------------------
  // Histogram updates, three per read with zero ones skipped
  // ---------------------------------------------------------------------------
  logic                update_ready;
  logic                head_valid;
  read_updates_t       head;
  logic                head_pop;
  logic          [2:0] nonzero;
  logic          [2:0] pending;
  logic          [1:0] pick;
  logic                pick_valid;
  logic                pick_final;
  logic          [1:0] phase_q;
  logic                out_valid_q;
  hist_update_t        out_q;
  logic                out_free;
  hist_update_t        item         [3];
  hist_update_t        picked;

  ryg_fifo #(
      .Width($bits(read_updates_t)),
      .Depth(UpdateFifoDepth)
  ) u_update_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(update_push),
      .push_ready(update_ready),
      .push_data (updates),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (update_count)
  );

  always_comb begin
    item[0] = '{bin: head.binned_bin, add_a: head.binned_a, add_b: head.binned_b};
    item[1] = '{bin: head.last_bin, add_a: head.last_a, add_b: head.last_b};
    item[2] = '{bin: AboveBinCode, add_a: head.above_a, add_b: head.above_b};
    for (int k = 0; k < 3; k++) begin
      nonzero[k] = (item[k].add_a != '0) || (item[k].add_b != '0);
      pending[k] = nonzero[k] && (2'(k) >= phase_q);
    end
    pick_valid = |pending;
    pick = pending[0] ? 2'd0 : (pending[1] ? 2'd1 : 2'd2);
    picked = pending[0] ? item[0] : (pending[1] ? item[1] : item[2]);
    pick_final = (pick == 2'd2) || ((pick == 2'd1) && !pending[2]) ||
        ((pick == 2'd0) && !pending[1] && !pending[2]);
  end

  assign out_free = !out_valid_q || hist_dlt_update_ready;
  assign head_pop = head_valid && out_free && (!pick_valid || pick_final);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      phase_q     <= '0;
    end else if (out_free) begin
      out_valid_q <= head_valid && pick_valid;
      if (head_pop) begin
        phase_q <= '0;
      end else if (head_valid) begin
        phase_q <= pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_free && head_valid && pick_valid) begin
      out_q <= picked;
    end
  end

  assign dlt_hist_update_valid = out_valid_q;
  assign dlt_hist_update       = out_q;

  assign queues_idle           = !head_valid && !out_valid_q && !dlt_wr_record_valid;
  assign queue_overflow        = (update_push && !update_ready) || (record_push && !record_ready);

endmodule
