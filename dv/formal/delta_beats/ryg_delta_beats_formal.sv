// =============================================================================
// ryg_delta_beats_formal.sv
// Delta engine beat path proof wrapper with a tracked entry
// =============================================================================

module ryg_delta_beats_formal
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
#(
    parameter int unsigned ShortBeatsMax = 4,
    parameter int unsigned LongBeats = ShortPageBeats,
    parameter int unsigned DataBits = BeatBits
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic                            stop,
    input logic                            ctx_request,
    input read_ctx_t                       ctx_value,
    input logic                            dout_request,
    input logic                            beat_valid_in,
    input logic      [       BeatBits-1:0] beat_data_in,
    input logic                            beat_last_in,
    input logic                            set_ready,
    input logic      [                1:0] map_ready,
    input logic                            window_free,
    input logic                            window_alloc_buffer,
    input logic                            window_current_buffer,
    input logic      [UpdateCountBits-1:0] update_level,
    input logic      [RecordCountBits-1:0] record_level,
    input logic      [  ClassWordBits-1:0] class_data,
    input logic                            track_request,

    // Observed for the testbench
    output logic dout_start,
    output logic read_good,
    output logic read_failed,
    output logic two_in_flight,
    output logic tracked_done,
    output logic flushed_entries
);

  // ---------------------------------------------------------------------------
  // Read context as the sequencer shows it
  // ---------------------------------------------------------------------------
  // Pages are either short, 1 to ShortBeatsMax beats with one read in flight,
  // or LongBeats beats, where a second read may start behind the first.
  localparam int unsigned SettleCycles = 2;

  read_ctx_t                     ctx_q;
  read_ctx_t                     ctx_shaped;
  logic      [              1:0] ctx_age_q;
  logic                          ctx_valid_q;
  logic                          ctx_load;
  logic                          credit;
  logic      [BeatIndexBits-1:0] request_beats;

  assign request_beats = ctx_value.page_beats;

  // Fields that the beat path and the credit do not read are held at zero
  always_comb begin
    ctx_shaped               = '0;
    ctx_shaped.page_index[0] = ctx_value.page_index[0];
    ctx_shaped.first_of_page = ctx_value.first_of_page;
    ctx_shaped.classify      = ctx_value.classify;
    ctx_shaped.window        = ctx_value.window;
    ctx_shaped.records       = ctx_value.records;
    ctx_shaped.bisect        = ctx_value.bisect;
    ctx_shaped.page_beats    = request_beats;
    if ((request_beats == '0) || (request_beats > BeatIndexBits'(ShortBeatsMax))) begin
      ctx_shaped.page_beats = BeatIndexBits'(LongBeats);
    end
  end

  // The DOUT transfers with credit, at least two cycles after its context
  // appeared, as the sequencer presents it
  assign dout_start = dout_request && credit && ctx_valid_q && (ctx_age_q == 2'(SettleCycles));
  assign ctx_load   = ctx_request && !dout_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q       <= '0;
      ctx_age_q   <= '0;
      ctx_valid_q <= 1'b0;
    end else if (ctx_load) begin
      ctx_q       <= ctx_shaped;
      ctx_age_q   <= '0;
      ctx_valid_q <= 1'b1;
    end else if (ctx_age_q != 2'(SettleCycles)) begin
      ctx_age_q <= ctx_age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat path under proof: intake, credit, prefetch, cell stage and counts
  // ---------------------------------------------------------------------------
  logic                              flush;
  logic                              burst_start;
  logic                              phy_ready;
  slot_t         [    SlotCount-1:0] slots;
  logic          [      TagBits-1:0] next_tag;
  logic          [   FlightBits-1:0] in_flight;
  logic                              trunc_valid;
  logic          [      TagBits-1:0] trunc_tag;
  logic          [BeatIndexBits-1:0] trunc_beats;
  logic                              beat_valid;
  beat_t                             beat_head;
  logic                              beat_pop;
  logic          [BeatCountBits-1:0] beat_count;
  logic                              burst_active;
  logic                              beat_taken;
  logic                              stray_beat;
  logic                              phy_stall;
  logic                              beat_overflow;
  logic                              state_valid;
  state_entry_t                      state_head;
  logic                              state_pop;
  logic                              write_valid;
  logic          [PairIndexBits-1:0] write_pair;
  logic          [StateWordBits-1:0] write_word;
  logic                              write_idle;
  logic                              state_overflow;
  logic                              class_read_valid;
  logic                              class_read_buffer;
  logic          [PairIndexBits-1:0] class_read_addr;
  logic                              class_valid;
  class_entry_t                      class_head;
  logic                              class_pop;
  logic                              class_overflow;
  stage_t                            s2_stage;
  cell_masks_t                       s2_masks;
  logic          [HalfClassBits-1:0] s2_class;
  logic                              s2_window_valid;
  window_write_t                     s2_window;
  logic                              order_error;
  logic                              end_valid;
  logic          [      TagBits-1:0] end_tag;
  logic                              end_error;
  read_counts_t                      end_counts;

  // Beat data narrower than a beat are zero-extended
  logic          [     BeatBits-1:0] beat_data;

  assign beat_data   = BeatBits'(beat_data_in[DataBits-1:0]);
  assign flush       = stop;
  assign burst_start = dout_start && !stop;

  ryg_delta_intake u_intake (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_data_valid(beat_valid_in),
      .phy_data_ready(phy_ready),
      .phy_data      (beat_data),
      .phy_data_last (beat_last_in),
      .burst_start   (burst_start),
      .start_tag     (next_tag),
      .start_beats   (ctx_q.page_beats),
      .flush         (flush),
      .trunc_valid   (trunc_valid),
      .trunc_tag     (trunc_tag),
      .trunc_beats   (trunc_beats),
      .beat_valid    (beat_valid),
      .beat_head     (beat_head),
      .beat_pop      (beat_pop),
      .beat_count    (beat_count),
      .burst_active  (burst_active),
      .beat_taken    (beat_taken),
      .stray_beat    (stray_beat),
      .stall         (phy_stall),
      .beat_overflow (beat_overflow)
  );

  ryg_delta_context u_context (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_dlt_ctx          (ctx_q),
      .seq_dlt_dout_start   (dout_start),
      .dlt_seq_credit       (credit),
      .burst_start          (burst_start),
      .flush                (flush),
      .trunc_valid          (trunc_valid),
      .trunc_tag            (trunc_tag),
      .trunc_beats          (trunc_beats),
      .end_valid            (end_valid),
      .end_index            (end_tag[0]),
      .window_alloc_buffer  (window_alloc_buffer),
      .window_current_buffer(window_current_buffer),
      .window_next_free     (window_free),
      .burst_active         (burst_active),
      .beat_count           (beat_count),
      .update_count         (update_level),
      .record_count         (record_level),
      .hist_dlt_set_ready   (set_ready),
      .fetch_dlt_map_ready  (map_ready),
      .slots                (slots),
      .next_tag             (next_tag),
      .in_flight            (in_flight)
  );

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
      .start_classify             (ctx_q.classify),
      .start_buffer               (ctx_q.page_index[0]),
      .dlt_fetch_class_read_valid (class_read_valid),
      .dlt_fetch_class_read_buffer(class_read_buffer),
      .dlt_fetch_class_read_addr  (class_read_addr),
      .fetch_dlt_class_read_data  (class_data),
      .head_valid                 (class_valid),
      .head                       (class_head),
      .pop                        (class_pop),
      .fifo_overflow              (class_overflow)
  );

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
      .order_error    (order_error)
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
  // Read model of the PHY data port
  // ---------------------------------------------------------------------------
  // A beat belongs to the DOUT outstanding at the start of its cycle. The read
  // ends on its last flag or on its page_beats-th beat, and with PHY_LENGTH
  // when the two disagree or a new DOUT transfers first. A stop drops the read.
  logic  [      TagBits-1:0] model_next_tag_q;
  logic  [      TagBits-1:0] model_tag_q;
  logic                      model_active_q;
  logic  [BeatIndexBits-1:0] model_taken_q;
  logic  [BeatIndexBits-1:0] model_beats_q;
  logic                      model_beat;
  logic                      model_expect_last;
  logic                      model_beat_end;
  logic                      model_cut;
  logic                      model_push;
  beat_t                     model_entry;

  assign model_beat = beat_valid_in && model_active_q && !stop;
  assign model_expect_last = ({1'b0, model_taken_q} + 1'b1 == {1'b0, model_beats_q});
  assign model_beat_end = model_beat && (beat_last_in || model_expect_last);
  assign model_cut = burst_start && model_active_q && !model_beat_end;
  assign model_push = model_beat || model_cut;

  always_comb begin
    model_entry        = '0;
    model_entry.tag    = model_tag_q;
    model_entry.index  = model_taken_q;
    model_entry.marker = !model_beat;
    model_entry.last   = model_beat_end || model_cut;
    model_entry.error  = model_cut || (model_beat && (beat_last_in != model_expect_last));
    model_entry.data   = model_beat ? beat_data : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_next_tag_q <= '0;
      model_tag_q      <= '0;
      model_active_q   <= 1'b0;
      model_taken_q    <= '0;
      model_beats_q    <= '0;
    end else if (stop) begin
      model_active_q <= 1'b0;
    end else if (burst_start) begin
      model_next_tag_q <= model_next_tag_q + 1'b1;
      model_tag_q      <= model_next_tag_q;
      model_active_q   <= 1'b1;
      model_taken_q    <= '0;
      model_beats_q    <= ctx_q.page_beats;
    end else if (model_beat) begin
      model_taken_q <= model_taken_q + 1'b1;
      if (model_beat_end) begin
        model_active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy model of the beat path
  // ---------------------------------------------------------------------------
  // Entries wait between the intake and the cell stage, then pass through
  // stage 2 and stage 3 one cycle each. A stop empties every stage.
  localparam int unsigned CountBits = BeatCountBits;
  localparam int unsigned BeatPtrBits = $clog2(BeatFifoDepth);

  logic                 cell_fire;
  logic [CountBits-1:0] model_count_q;
  logic                 model_s2_q;
  logic                 model_s3_q;
  logic [ FlightBits:0] model_flight_q;
  logic                 model_s2_last_q;
  logic                 model_s3_last_q;
  logic                 model_read_end;
  logic                 stop_q;

  assign cell_fire = beat_pop && !stop;
  assign model_read_end = model_s3_q && model_s3_last_q && !stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q  <= '0;
      model_s2_q     <= 1'b0;
      model_s3_q     <= 1'b0;
      model_flight_q <= '0;
      stop_q         <= 1'b0;
    end else if (stop) begin
      model_count_q  <= '0;
      model_s2_q     <= 1'b0;
      model_s3_q     <= 1'b0;
      model_flight_q <= '0;
      stop_q         <= 1'b1;
    end else begin
      model_count_q <= model_count_q + CountBits'(model_push) - CountBits'(cell_fire);
      model_s2_q <= cell_fire;
      model_s3_q <= model_s2_q;
      stop_q <= 1'b0;
      model_flight_q <= model_flight_q + (FlightBits + 1)'(burst_start) -
          (FlightBits + 1)'(model_read_end);
    end
  end

  // The model keeps the last flag of the entry the cell stage took
  always_ff @(posedge clk) begin
    model_s2_last_q <= beat_head.last;
    model_s3_last_q <= model_s2_last_q;
  end

  // A length error since the last stop, from an entry with its error flag
  logic model_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_error_q <= 1'b0;
    end else if (stop) begin
      model_error_q <= 1'b0;
    end else if (model_push && model_entry.error) begin
      model_error_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked entry
  // ---------------------------------------------------------------------------
  // One entry, chosen freely by track_request when it is pushed, is followed
  // with the number of entries ahead of it to the cell stage, then through
  // stage 2 to stage 3. Its read's page_beats and the data beats of its read
  // seen at stage 3 before it are kept, so its end can be judged.

  // Entries compare on their control fields and the data bits driven
  function automatic logic same_entry(beat_t left, beat_t right);
    return (left.tag == right.tag) && (left.index == right.index) &&
        (left.marker == right.marker) && (left.last == right.last) &&
        (left.error == right.error) && (left.data[DataBits-1:0] == right.data[DataBits-1:0]);
  endfunction

  localparam logic [1:0] TrackIdle = 2'd0;
  localparam logic [1:0] TrackQueued = 2'd1;
  localparam logic [1:0] TrackStage2 = 2'd2;
  localparam logic [1:0] TrackStage3 = 2'd3;

  logic  [              1:0] track_q;
  logic  [    CountBits-1:0] ahead_q;
  beat_t                     tracked_q;
  logic  [BeatIndexBits-1:0] tracked_beats_q;
  logic                      track_start;
  logic                      track_head;
  logic                      track_fire;
  logic  [BeatIndexBits-1:0] s3_read_beats_q;

  assign track_start  = track_request && model_push && !stop && (track_q == TrackIdle);
  assign track_head   = (track_q == TrackQueued) && (ahead_q == '0);
  assign track_fire   = track_head && cell_fire;
  assign tracked_done = (track_q == TrackStage3) && !stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= TrackIdle;
      ahead_q <= '0;
    end else if (stop) begin
      track_q <= TrackIdle;
    end else begin
      case (track_q)
        TrackIdle: begin
          if (track_start) begin
            track_q <= TrackQueued;
            ahead_q <= model_count_q - CountBits'(cell_fire);
          end
        end
        TrackQueued: begin
          if (track_fire) begin
            track_q <= TrackStage2;
          end else begin
            ahead_q <= ahead_q - CountBits'(cell_fire);
          end
        end
        TrackStage2: track_q <= TrackStage3;
        default: track_q <= TrackIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_q       <= model_entry;
      tracked_beats_q <= model_beats_q;
    end
  end

  // Data beats of the read now leaving stage 3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_read_beats_q <= '0;
    end else if (stop || model_read_end) begin
      s3_read_beats_q <= '0;
    end else if (model_s3_q && !model_s3_last_q) begin
      s3_read_beats_q <= s3_read_beats_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reach, for the testbench
  // ---------------------------------------------------------------------------
  assign read_good       = end_valid && !end_error;
  assign read_failed     = end_valid && end_error;
  assign two_in_flight   = (in_flight == FlightBits'(2));
  assign flushed_entries = stop && (model_count_q != '0);

  // ---------------------------------------------------------------------------
  // Internal state used by the properties
  // ---------------------------------------------------------------------------
  logic                       intake_push;
  beat_t                      intake_entry;
  logic   [      TagBits-1:0] intake_tag;
  logic   [BeatIndexBits-1:0] intake_taken;
  logic   [BeatIndexBits-1:0] intake_beats;
  logic                       s3_valid;
  stage_t                     s3_stage;
  logic   [BeatCountBits-1:0] beat_write_ptr;
  logic   [BeatCountBits-1:0] beat_read_ptr;
  beat_t                      tracked_slot_entry;
  logic   [              3:0] open_reads;
  logic                       context_error;

  assign intake_push        = u_intake.push_valid;
  assign context_error      = u_context.length_error_q;
  assign intake_entry       = u_intake.push_beat;
  assign intake_tag         = u_intake.tag_q;
  assign intake_taken       = u_intake.taken_q;
  assign intake_beats       = u_intake.beats_q;
  assign s3_stage           = u_count.s3_stage_q;
  assign s3_valid           = s3_stage.valid;
  assign beat_write_ptr     = BeatCountBits'(u_intake.u_beat_fifo.write_ptr_q);
  assign beat_read_ptr      = BeatCountBits'(u_intake.u_beat_fifo.read_ptr_q);
  assign tracked_slot_entry = u_intake.u_beat_fifo.entry_q[BeatPtrBits'(beat_read_ptr+ahead_q)];

  // Reads not yet ended: the one receiving beats, and one per last entry
  // waiting in the beat FIFO, stage 2 or stage 3
  always_comb begin
    beat_t                     slot_entry;
    logic  [BeatCountBits-1:0] slot_offset;

    open_reads = 4'(model_active_q) + 4'(model_s2_q && model_s2_last_q) +
        4'(model_s3_q && model_s3_last_q);
    for (int slot = 0; slot < BeatFifoDepth; slot++) begin
      slot_entry  = u_intake.u_beat_fifo.entry_q[slot];
      slot_offset = BeatCountBits'(BeatPtrBits'(slot - beat_read_ptr));
      if ((slot_offset < model_count_q) && slot_entry.last) begin
        open_reads = open_reads + 1'b1;
      end
    end
  end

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
      // Intake: every accepted beat and every cut enters the path as the
      // model expects, and nothing else does
      p_push_when : assert (intake_push == model_push);
      p_push_entry : assert (!model_push || same_entry(intake_entry, model_entry));

      // Cell stage: exactly the pushed entries, in order, each once
      p_count : assert (beat_count == model_count_q);
      p_fire_held : assert (!cell_fire || (model_count_q != '0));
      p_tracked_head : assert (!track_head || (beat_valid && same_entry(beat_head, tracked_q)));
      p_tracked_s2 :
      assert ((track_q != TrackStage2) ||
          (s2_stage.valid && (s2_stage.tag == tracked_q.tag) &&
           (s2_stage.last == tracked_q.last) && (s2_stage.error == tracked_q.error)));
      p_tracked_s3 :
      assert ((track_q != TrackStage3) ||
          (s3_valid && (s3_stage.tag == tracked_q.tag) && (s3_stage.last == tracked_q.last) &&
           (s3_stage.error == tracked_q.error)));

      // End of read: once, on its last entry, with the length error it earned
      p_end_when : assert (end_valid == model_read_end);
      p_end_error : assert (!(tracked_done && tracked_q.last) || (end_error == tracked_q.error));
      p_flight : assert (in_flight == FlightBits'(model_flight_q));

      // Credit: never while a burst is open, so no DOUT cuts one, and never
      // after a length error before the stop
      p_credit_idle : assert (!credit || !burst_active);
      p_credit_error : assert (!credit || !model_error_q);

      // Flush: nothing of the dropped read is left
      p_flush_empty :
      assert (!stop_q ||
          ((beat_count == '0) && !s2_stage.valid && !s3_valid && !burst_active &&
           (in_flight == '0)));

`ifdef BEAT_ROOM_ASSUMED
      // Proved to a bounded depth by the rate task
      assume (!beat_overflow);
`else
      // Rate: the cell stage keeps up, so no entry or prefetched word is
      // refused, and every beat meets the words of its own pair
      p_beat_room : assert (!beat_overflow);
      p_beat_level : assert (beat_count <= BeatCountBits'(BeatLevelMax));
      p_prefetch_room : assert (!state_overflow && !class_overflow);
      p_cell_order : assert (!order_error);

      // End of read: a clean read ends after exactly its page's beats
      p_end_index : assert (!tracked_done || (s3_read_beats_q == tracked_q.index));
      p_end_length :
      assert (!(tracked_done && tracked_q.last && !tracked_q.error) ||
          (s3_read_beats_q + 1'b1 == tracked_beats_q));
`endif

      // Inductive lemmas
      l_context :
      assert (!ctx_valid_q ||
          ((ctx_q.page_beats != '0) &&
           ((ctx_q.page_beats <= BeatIndexBits'(ShortBeatsMax)) ||
            (ctx_q.page_beats == BeatIndexBits'(LongBeats)))));
      l_tags : assert ((next_tag == model_next_tag_q) && (intake_tag == model_tag_q));
      l_active : assert (burst_active == model_active_q);
      l_taken :
      assert (!model_active_q ||
          ((intake_taken == model_taken_q) && (intake_beats == model_beats_q) &&
           (model_taken_q < model_beats_q)));
      l_stages :
      assert ((s2_stage.valid == model_s2_q) && (s3_valid == model_s3_q) &&
          (!model_s2_q || (s2_stage.last == model_s2_last_q)) &&
          (!model_s3_q || (s3_stage.last == model_s3_last_q)));
      l_count_bound : assert (model_count_q <= CountBits'(BeatFifoDepth));
      l_flight_bound :
      assert ((model_flight_q <= (FlightBits + 1)'(SlotCount)) &&
          (!credit || (model_flight_q <= (FlightBits + 1)'(1))));
      l_open_reads : assert (4'(model_flight_q) == open_reads);
      l_track_ahead : assert ((track_q != TrackQueued) || (ahead_q < model_count_q));
      l_tracked_slot :
      assert ((track_q != TrackQueued) || same_entry(tracked_slot_entry, tracked_q));
      l_error : assert (context_error == model_error_q);
      l_fifo_ptr :
      assert (beat_write_ptr == BeatCountBits'(BeatPtrBits'(beat_read_ptr + model_count_q)));
    end
  end
`endif

endmodule
