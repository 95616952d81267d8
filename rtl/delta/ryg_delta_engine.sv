// =============================================================================
// ryg_delta_engine.sv
// Page delta engine
// =============================================================================

module ryg_delta_engine
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PHY read data
    input  logic                phy_data_valid,
    output logic                phy_data_ready,
    input  logic [BeatBits-1:0] phy_data,
    input  logic                phy_data_last,

    // Sequencer
    input  logic      seq_dlt_dout_start,
    input  read_ctx_t seq_dlt_ctx,
    output logic      dlt_seq_credit,
    output logic      dlt_seq_burst_busy,
    output logic      dlt_seq_beat,

    // Sweep controller
    input  logic                     sweep_unit_stop,
    output logic                     dlt_sweep_read_done,
    output logic [CellCountBits-1:0] dlt_sweep_conducting,
    output logic                     dlt_sweep_length_error,
    output logic                     dlt_sweep_idle,

    // Histogram RAM
    output logic         dlt_hist_update_valid,
    input  logic         hist_dlt_update_ready,
    output hist_update_t dlt_hist_update,
    input  logic         hist_dlt_set_ready,

    // Result writer
    output logic                              dlt_wr_record_valid,
    input  logic                              wr_dlt_record_ready,
    output read_record_t                      dlt_wr_record,
    output logic                              dlt_wr_window_valid,
    input  logic                              wr_dlt_window_ready,
    output logic                              dlt_wr_window_buffer,
    output logic         [   AxiAddrBits-1:0] dlt_wr_window_addr,
    input  logic                              wr_dlt_window_done,
    input  logic                              wr_dlt_window_read_valid,
    input  logic                              wr_dlt_window_read_buffer,
    input  logic         [WindowAddrBits-1:0] wr_dlt_window_read_addr,
    output logic         [WindowWordBits-1:0] dlt_wr_window_read_data,

    // Reference fetch
    input  logic [              1:0] fetch_dlt_map_ready,
    output logic                     dlt_fetch_class_read_valid,
    output logic                     dlt_fetch_class_read_buffer,
    output logic [PairIndexBits-1:0] dlt_fetch_class_read_addr,
    input  logic [ClassWordBits-1:0] fetch_dlt_class_read_data,
    output logic                     dlt_fetch_map_release,
    output logic                     dlt_fetch_map_release_buffer,

    // Registers
    output logic dlt_regs_busy,
    output logic dlt_regs_read_done,
    output logic dlt_regs_stray_beat,
    output logic dlt_regs_stall
);

  // ---------------------------------------------------------------------------
  // Internal wiring
  // ---------------------------------------------------------------------------
  logic                                flush;
  logic                                burst_start;

  slot_t         [      SlotCount-1:0] slots;
  logic          [        TagBits-1:0] next_tag;
  logic          [     FlightBits-1:0] in_flight;

  logic                                trunc_valid;
  logic          [        TagBits-1:0] trunc_tag;
  logic          [  BeatIndexBits-1:0] trunc_beats;

  logic                                beat_valid;
  beat_t                               beat_head;
  logic                                beat_pop;
  logic          [  BeatCountBits-1:0] beat_count;
  logic                                burst_active;

  logic                                state_valid;
  state_entry_t                        state_head;
  logic                                state_pop;
  logic                                write_valid;
  logic          [  PairIndexBits-1:0] write_pair;
  logic          [  StateWordBits-1:0] write_word;
  logic                                write_idle;

  logic                                class_valid;
  class_entry_t                        class_head;
  logic                                class_pop;

  stage_t                              s2_stage;
  cell_masks_t                         s2_masks;
  logic          [  HalfClassBits-1:0] s2_class;
  logic                                s2_window_valid;
  window_write_t                       s2_window;

  logic                                end_valid;
  logic                                end_error;
  read_counts_t                        end_counts;

  logic                                window_alloc;
  logic                                window_alloc_buffer;
  logic                                window_current_buffer;
  logic                                window_next_free;
  logic                                dump_push;
  logic                                dump_buffer;
  logic          [    AxiAddrBits-1:0] dump_addr;
  logic                                request_idle;

  logic          [UpdateCountBits-1:0] update_count;
  logic          [RecordCountBits-1:0] record_count;
  logic                                queues_idle;

  // Observed only by the bound checker, which also checks the upper tag bits
  // verilator lint_off UNUSEDSIGNAL
  logic          [        TagBits-1:0] end_tag;
  logic                                beat_overflow;
  logic                                state_overflow;
  logic                                class_overflow;
  logic                                queue_overflow;
  logic                                window_error;
  logic                                cell_order_error;
  logic          [                1:0] window_filling;
  logic          [                1:0] window_dumping;
  // verilator lint_on UNUSEDSIGNAL

  // A DOUT in the cycle of a stop is dropped with the read it belongs to
  assign flush = sweep_unit_stop;
  assign burst_start = seq_dlt_dout_start && !sweep_unit_stop;
  assign window_alloc = burst_start && seq_dlt_ctx.window && seq_dlt_ctx.first_of_page &&
      !seq_dlt_ctx.bisect;

  // ---------------------------------------------------------------------------
  // Beat intake
  // ---------------------------------------------------------------------------
  ryg_delta_intake u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_data_valid(phy_data_valid),
      .phy_data_ready(phy_data_ready),
      .phy_data      (phy_data),
      .phy_data_last (phy_data_last),
      .burst_start   (burst_start),
      .start_tag     (next_tag),
      .start_beats   (seq_dlt_ctx.page_beats),
      .flush         (flush),
      .trunc_valid   (trunc_valid),
      .trunc_tag     (trunc_tag),
      .trunc_beats   (trunc_beats),
      .beat_valid    (beat_valid),
      .beat_head     (beat_head),
      .beat_pop      (beat_pop),
      .beat_count    (beat_count),
      .burst_active  (burst_active),
      .beat_taken    (dlt_seq_beat),
      .stray_beat    (dlt_regs_stray_beat),
      .stall         (dlt_regs_stall),
      .beat_overflow (beat_overflow)
  );

  assign dlt_seq_burst_busy = burst_active;

  // ---------------------------------------------------------------------------
  // Burst slots and read credit
  // ---------------------------------------------------------------------------
  ryg_delta_context u_context (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_dlt_ctx          (seq_dlt_ctx),
      .seq_dlt_dout_start   (seq_dlt_dout_start),
      .dlt_seq_credit       (dlt_seq_credit),
      .burst_start          (burst_start),
      .flush                (flush),
      .trunc_valid          (trunc_valid),
      .trunc_tag            (trunc_tag),
      .trunc_beats          (trunc_beats),
      .end_valid            (end_valid),
      .end_index            (end_tag[0]),
      .window_alloc_buffer  (window_alloc_buffer),
      .window_current_buffer(window_current_buffer),
      .window_next_free     (window_next_free),
      .burst_active         (burst_active),
      .beat_count           (beat_count),
      .update_count         (update_count),
      .record_count         (record_count),
      .hist_dlt_set_ready   (hist_dlt_set_ready),
      .fetch_dlt_map_ready  (fetch_dlt_map_ready),
      .slots                (slots),
      .next_tag             (next_tag),
      .in_flight            (in_flight)
  );

  // ---------------------------------------------------------------------------
  // Page state and class map prefetch
  // ---------------------------------------------------------------------------
  ryg_delta_state_fetch u_state_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .slots        (slots),
      .next_tag     (next_tag),
      .head_valid   (state_valid),
      .head         (state_head),
      .pop          (state_pop),
      .write_valid  (write_valid),
      .write_pair   (write_pair),
      .write_word   (write_word),
      .write_idle   (write_idle),
      .fifo_overflow(state_overflow)
  );

  ryg_delta_class_fetch u_class_fetch (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .flush                      (flush),
      .slots                      (slots),
      .next_tag                   (next_tag),
      .burst_start                (burst_start),
      .start_classify             (seq_dlt_ctx.classify),
      .start_buffer               (seq_dlt_ctx.page_index[0]),
      .dlt_fetch_class_read_valid (dlt_fetch_class_read_valid),
      .dlt_fetch_class_read_buffer(dlt_fetch_class_read_buffer),
      .dlt_fetch_class_read_addr  (dlt_fetch_class_read_addr),
      .fetch_dlt_class_read_data  (fetch_dlt_class_read_data),
      .head_valid                 (class_valid),
      .head                       (class_head),
      .pop                        (class_pop),
      .fifo_overflow              (class_overflow)
  );

  // ---------------------------------------------------------------------------
  // Cell stage and counts
  // ---------------------------------------------------------------------------
  ryg_delta_cell u_cell (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .slots          (slots),
      .next_tag       (next_tag),
      .beat_valid     (beat_valid),
      .beat           (beat_head),
      .beat_pop       (beat_pop),
      .state_valid    (state_valid),
      .state_head     (state_head),
      .state_pop      (state_pop),
      .class_valid    (class_valid),
      .class_head     (class_head),
      .class_pop      (class_pop),
      .write_valid    (write_valid),
      .write_pair     (write_pair),
      .write_word     (write_word),
      .s2_stage       (s2_stage),
      .s2_masks       (s2_masks),
      .s2_class       (s2_class),
      .s2_window_valid(s2_window_valid),
      .s2_window      (s2_window),
      .order_error    (cell_order_error)
  );

  ryg_delta_count u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .s2_stage  (s2_stage),
      .s2_masks  (s2_masks),
      .s2_class  (s2_class),
      .end_valid (end_valid),
      .end_tag   (end_tag),
      .end_error (end_error),
      .end_counts(end_counts)
  );

  // ---------------------------------------------------------------------------
  // Window records
  // ---------------------------------------------------------------------------
  ryg_delta_window u_window (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .s2_window_valid          (s2_window_valid),
      .s2_window                (s2_window),
      .alloc                    (window_alloc),
      .alloc_buffer             (window_alloc_buffer),
      .current_buffer           (window_current_buffer),
      .next_free                (window_next_free),
      .dump_push                (dump_push),
      .dump_buffer              (dump_buffer),
      .dump_addr                (dump_addr),
      .dlt_wr_window_valid      (dlt_wr_window_valid),
      .wr_dlt_window_ready      (wr_dlt_window_ready),
      .dlt_wr_window_buffer     (dlt_wr_window_buffer),
      .dlt_wr_window_addr       (dlt_wr_window_addr),
      .wr_dlt_window_done       (wr_dlt_window_done),
      .wr_dlt_window_read_valid (wr_dlt_window_read_valid),
      .wr_dlt_window_read_buffer(wr_dlt_window_read_buffer),
      .wr_dlt_window_read_addr  (wr_dlt_window_read_addr),
      .dlt_wr_window_read_data  (dlt_wr_window_read_data),
      .request_idle             (request_idle),
      .filling                  (window_filling),
      .dumping                  (window_dumping),
      .protocol_error           (window_error)
  );

  // ---------------------------------------------------------------------------
  // End of read
  // ---------------------------------------------------------------------------
  ryg_delta_output u_output (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .flush                       (flush),
      .end_valid                   (end_valid),
      .end_error                   (end_error),
      .end_slot                    (slots[end_tag[0]]),
      .end_counts                  (end_counts),
      .dlt_sweep_read_done         (dlt_sweep_read_done),
      .dlt_sweep_conducting        (dlt_sweep_conducting),
      .dlt_sweep_length_error      (dlt_sweep_length_error),
      .dlt_regs_read_done          (dlt_regs_read_done),
      .dlt_hist_update_valid       (dlt_hist_update_valid),
      .hist_dlt_update_ready       (hist_dlt_update_ready),
      .dlt_hist_update             (dlt_hist_update),
      .dlt_wr_record_valid         (dlt_wr_record_valid),
      .wr_dlt_record_ready         (wr_dlt_record_ready),
      .dlt_wr_record               (dlt_wr_record),
      .dlt_fetch_map_release       (dlt_fetch_map_release),
      .dlt_fetch_map_release_buffer(dlt_fetch_map_release_buffer),
      .dump_push                   (dump_push),
      .dump_buffer                 (dump_buffer),
      .dump_addr                   (dump_addr),
      .update_count                (update_count),
      .record_count                (record_count),
      .queues_idle                 (queues_idle),
      .queue_overflow              (queue_overflow)
  );

  // ---------------------------------------------------------------------------
  // Idle and busy
  // ---------------------------------------------------------------------------
  logic idle_q;
  logic idle_d;

  assign idle_d = !burst_active && !seq_dlt_dout_start && (in_flight == '0) && !beat_valid &&
      !s2_stage.valid && !end_valid && write_idle && queues_idle && request_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= idle_d;
    end
  end

  assign dlt_sweep_idle = idle_q;
  assign dlt_regs_busy  = !idle_q;

endmodule
