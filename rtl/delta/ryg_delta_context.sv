// =============================================================================
// ryg_delta_context.sv
// Burst slots, in-flight reads and read credit
// =============================================================================

module ryg_delta_context
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  read_ctx_t seq_dlt_ctx,
    input  logic      seq_dlt_dout_start,
    output logic      dlt_seq_credit,

    // Burst events
    input logic                     burst_start,
    input logic                     flush,
    input logic                     trunc_valid,
    input logic [      TagBits-1:0] trunc_tag,
    input logic [BeatIndexBits-1:0] trunc_beats,
    input logic                     end_valid,
    input logic                     end_index,

    // Window buffers
    input logic window_alloc_buffer,
    input logic window_current_buffer,
    input logic window_next_free,

    // Intake and queue levels
    input logic                       burst_active,
    input logic [  BeatCountBits-1:0] beat_count,
    input logic [UpdateCountBits-1:0] update_count,
    input logic [RecordCountBits-1:0] record_count,

    // Other units
    input logic       hist_dlt_set_ready,
    input logic [1:0] fetch_dlt_map_ready,

    // Slots and tags
    output slot_t [SlotCount-1:0] slots,
    output logic [TagBits-1:0] next_tag,
    output logic [FlightBits-1:0] in_flight
);

  // ---------------------------------------------------------------------------
  // Tags and slots
  // ---------------------------------------------------------------------------
  slot_t       [ SlotCount-1:0] slots_q;
  logic        [   TagBits-1:0] next_tag_q;
  logic        [FlightBits-1:0] in_flight_q;
  logic        [FlightBits-1:0] reserve_update_q;
  logic        [FlightBits-1:0] reserve_record_q;
  logic signed [ LevelBits-1:0] level_current_q;
  logic signed [ LevelBits-1:0] level_previous_q;
  logic                         credit_q;

  slot_t                        start_slot;
  // verilator lint_off UNUSEDSIGNAL
  // Only two flags of the finished read's context are needed here
  slot_t                        end_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic                         start_update;
  logic                         start_record;
  logic                         end_update;
  logic                         end_record;
  logic                         descending;

  assign descending = (seq_dlt_ctx.order == OrderDescending);

  // Descending reads bin at the offset of the level before their own
  always_comb begin
    start_slot       = '0;
    start_slot.valid = 1'b1;
    start_slot.tag   = next_tag_q;
    start_slot.beats = seq_dlt_ctx.page_beats;
    start_slot.ctx   = seq_dlt_ctx;
    if (descending) begin
      start_slot.bin_level = seq_dlt_ctx.first_of_level ? level_current_q : level_previous_q;
    end else begin
      start_slot.bin_level = seq_dlt_ctx.level;
    end
    start_slot.window_buffer = seq_dlt_ctx.first_of_page ? window_alloc_buffer :
        window_current_buffer;
  end

  assign end_slot     = slots_q[end_index];
  assign start_update = !seq_dlt_ctx.bisect;
  assign start_record = seq_dlt_ctx.records;
  assign end_update   = end_valid && !end_slot.ctx.bisect;
  assign end_record   = end_valid && end_slot.ctx.records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_q          <= '0;
      next_tag_q       <= '0;
      in_flight_q      <= '0;
      reserve_update_q <= '0;
      reserve_record_q <= '0;
      level_current_q  <= '0;
      level_previous_q <= '0;
    end else if (flush) begin
      for (int s = 0; s < SlotCount; s++) begin
        slots_q[s].valid <= 1'b0;
      end
      in_flight_q      <= '0;
      reserve_update_q <= '0;
      reserve_record_q <= '0;
    end else begin
      if (burst_start) begin
        slots_q[next_tag_q[0]] <= start_slot;
        next_tag_q             <= next_tag_q + 1'b1;
        level_current_q        <= seq_dlt_ctx.level;
        if (seq_dlt_ctx.first_of_level) begin
          level_previous_q <= level_current_q;
        end
      end
      if (trunc_valid && (slots_q[trunc_tag[0]].tag == trunc_tag)) begin
        slots_q[trunc_tag[0]].beats <= trunc_beats;
      end

      in_flight_q <= in_flight_q + FlightBits'(burst_start) - FlightBits'(end_valid);
      reserve_update_q <= reserve_update_q + FlightBits'(burst_start && start_update) -
          FlightBits'(end_update);
      reserve_record_q <= reserve_record_q + FlightBits'(burst_start && start_record) -
          FlightBits'(end_record);
    end
  end

  // ---------------------------------------------------------------------------
  // Read credit for the context shown by the sequencer
  // ---------------------------------------------------------------------------
  logic flight_ok;
  logic lag_ok;
  logic window_ok;
  logic map_ok;
  logic set_ok;
  logic update_ok;
  logic record_ok;

  always_comb begin
    if (seq_dlt_ctx.page_beats < BeatIndexBits'(ShortPageBeats)) begin
      flight_ok = (in_flight_q == '0);
    end else begin
      flight_ok = (in_flight_q <= FlightBits'(1));
    end
    lag_ok = (beat_count <= BeatCountBits'(CreditLagMax));
    window_ok = !(seq_dlt_ctx.window && seq_dlt_ctx.first_of_page && !seq_dlt_ctx.bisect) ||
        window_next_free;
    map_ok = !seq_dlt_ctx.classify || fetch_dlt_map_ready[seq_dlt_ctx.page_index[0]];
    set_ok = seq_dlt_ctx.bisect || hist_dlt_set_ready;
    update_ok = seq_dlt_ctx.bisect || (32'(update_count) + 32'(reserve_update_q) < UpdateFifoDepth);
    record_ok = !seq_dlt_ctx.records ||
        (32'(record_count) + 32'(reserve_record_q) < RecordFifoDepth);
  end

  // No credit while beats of the last burst are still expected, nor after a length error until
  // the stop. A burst that ends short leaves words prefetched for its missing pairs, and these
  // would hold up the next read's first beats for up to five cycles while they keep arriving.
  logic length_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_error_q <= 1'b0;
    end else if (flush) begin
      length_error_q <= 1'b0;
    end else if (trunc_valid) begin
      length_error_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= !seq_dlt_dout_start && !flush && !burst_active && !length_error_q && flight_ok &&
          lag_ok && window_ok && map_ok && set_ok && update_ok && record_ok;
    end
  end

  assign dlt_seq_credit = credit_q;
  assign slots          = slots_q;
  assign next_tag       = next_tag_q;
  assign in_flight      = in_flight_q;

endmodule
