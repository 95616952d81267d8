// =============================================================================
// ryg_delta_beats_formal_sva.sv
// Concurrent assertions of the delta beat accounting proof
// =============================================================================

module ryg_delta_beats_formal_sva
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
#(
    parameter int unsigned DataBits = BeatBits
) (
    input logic clk,
    input logic rst_n,
    input logic stop,

    // Intake and model
    input logic                      intake_push,
    input beat_t                     intake_entry,
    input logic                      model_push,
    input beat_t                     model_entry,
    input logic  [BeatCountBits-1:0] beat_count,
    input logic  [BeatCountBits-1:0] model_count_q,
    input logic                      cell_fire,
    input logic                      beat_valid,
    input beat_t                     beat_head,

    // Tracked entry
    input logic  [              1:0] track_q,
    input logic                      track_head,
    input logic                      tracked_done,
    input beat_t                     tracked_q,
    input logic  [BeatIndexBits-1:0] tracked_beats_q,
    input logic  [BeatIndexBits-1:0] s3_read_beats_q,
    input beat_t                     tracked_slot_entry,
    input logic  [BeatCountBits-1:0] ahead_q,

    // Stages and end of read
    input stage_t                  s2_stage,
    input stage_t                  s3_stage,
    input logic                    end_valid,
    input logic                    end_error,
    input logic                    model_read_end,
    input logic   [FlightBits-1:0] in_flight,
    input logic   [  FlightBits:0] model_flight_q,
    input logic   [           3:0] open_reads,
    input logic                    burst_active,
    input logic                    credit,
    input logic                    model_error_q,
    input logic                    context_error,

    // Rate
    input logic beat_overflow,
    input logic state_overflow,
    input logic class_overflow,
    input logic order_error,

    // Design state against the model
    input logic      [      TagBits-1:0] next_tag,
    input logic      [      TagBits-1:0] model_next_tag_q,
    input logic      [      TagBits-1:0] intake_tag,
    input logic      [      TagBits-1:0] model_tag_q,
    input logic                          model_active_q,
    input logic      [BeatIndexBits-1:0] intake_taken,
    input logic      [BeatIndexBits-1:0] intake_beats,
    input logic      [BeatIndexBits-1:0] model_taken_q,
    input logic      [BeatIndexBits-1:0] model_beats_q,
    input logic                          model_s2_q,
    input logic                          model_s3_q,
    input logic                          model_s2_last_q,
    input logic                          model_s3_last_q,
    input logic      [BeatCountBits-1:0] beat_write_ptr,
    input logic      [BeatCountBits-1:0] beat_read_ptr,
    input logic                          ctx_valid_q,
    input read_ctx_t                     ctx_q
);

  localparam int unsigned BeatPtrBits = $clog2(BeatFifoDepth);

  // Tracked entry phases of the wrapper
  localparam logic [1:0] TrackQueued = 2'd1;
  localparam logic [1:0] TrackStage2 = 2'd2;
  localparam logic [1:0] TrackStage3 = 2'd3;

  function automatic logic same_entry(beat_t left, beat_t right);
    return (left.tag == right.tag) && (left.index == right.index) &&
        (left.marker == right.marker) && (left.last == right.last) &&
        (left.error == right.error) && (left.data[DataBits-1:0] == right.data[DataBits-1:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  p_push_when :
  assert property (@(posedge clk) disable iff (!rst_n) intake_push == model_push);

  p_push_entry :
  assert property (@(posedge clk) disable iff (!rst_n) model_push |-> same_entry(
      intake_entry, model_entry
  ));

  // ---------------------------------------------------------------------------
  // Cell stage
  // ---------------------------------------------------------------------------
  p_count :
  assert property (@(posedge clk) disable iff (!rst_n) beat_count == model_count_q);

  p_fire_held :
  assert property (@(posedge clk) disable iff (!rst_n) cell_fire |-> model_count_q != '0);

  p_tracked_head :
  assert property (@(posedge clk) disable iff (!rst_n) track_head |-> beat_valid && same_entry(
      beat_head, tracked_q
  ));

  p_tracked_s2 :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackStage2 |->
      s2_stage.valid && (s2_stage.tag == tracked_q.tag) && (s2_stage.last == tracked_q.last)
      && (s2_stage.error == tracked_q.error));

  p_tracked_s3 :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackStage3 |->
      s3_stage.valid && (s3_stage.tag == tracked_q.tag) && (s3_stage.last == tracked_q.last)
      && (s3_stage.error == tracked_q.error));

  // ---------------------------------------------------------------------------
  // End of read
  // ---------------------------------------------------------------------------
  p_end_when :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid == model_read_end);

  p_end_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracked_done && tracked_q.last |-> end_error == tracked_q.error);

  p_end_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracked_done |-> s3_read_beats_q == tracked_q.index);

  p_end_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracked_done && tracked_q.last && !tracked_q.error |->
      s3_read_beats_q + 1'b1 == tracked_beats_q);

  p_credit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) credit |-> !burst_active);

  p_credit_error :
  assert property (@(posedge clk) disable iff (!rst_n) credit |-> !model_error_q);

  p_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight == FlightBits'(model_flight_q));

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  p_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |=> (beat_count == '0) && !s2_stage.valid && !s3_stage.valid && !burst_active
      && (in_flight == '0));

  // ---------------------------------------------------------------------------
  // Rate
  // ---------------------------------------------------------------------------
  p_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_overflow);

  p_beat_level :
  assert property (@(posedge clk) disable iff (!rst_n) beat_count <= BeatCountBits'(BeatLevelMax));

  p_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) !state_overflow && !class_overflow);

  p_cell_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_error);

  // ---------------------------------------------------------------------------
  // Inductive lemmas
  // ---------------------------------------------------------------------------
  l_context :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_valid_q |-> ctx_q.page_beats != '0);

  l_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (next_tag == model_next_tag_q) && (intake_tag == model_tag_q));

  l_active :
  assert property (@(posedge clk) disable iff (!rst_n) burst_active == model_active_q);

  l_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_active_q |->
      (intake_taken == model_taken_q) && (intake_beats == model_beats_q)
      && (model_taken_q < model_beats_q));

  l_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s2_stage.valid == model_s2_q) && (s3_stage.valid == model_s3_q)
    && (!model_s2_q || (s2_stage.last == model_s2_last_q))
    && (!model_s3_q || (s3_stage.last == model_s3_last_q)));

  l_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_count_q <= BeatCountBits'(BeatFifoDepth));

  l_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (model_flight_q <= (FlightBits + 1)'(SlotCount))
    && (!credit || (model_flight_q <= (FlightBits + 1)'(1))));

  l_open_reads :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(model_flight_q) == open_reads);

  l_track_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackQueued |-> ahead_q < model_count_q);

  l_tracked_slot :
  assert property (@(posedge clk) disable iff (!rst_n) track_q == TrackQueued |-> same_entry(
      tracked_slot_entry, tracked_q
  ));

  l_error :
  assert property (@(posedge clk) disable iff (!rst_n) context_error == model_error_q);

  l_fifo_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_write_ptr == BeatCountBits'(BeatPtrBits'(beat_read_ptr + model_count_q)));

endmodule

bind ryg_delta_beats_formal ryg_delta_beats_formal_sva #(.DataBits(DataBits)) u_sva (.*);
