// =============================================================================
// tb_rrs_data.sv
// Unit testbench of the read data path and soft buffers
// =============================================================================

module tb_rrs_data;

  import ryg_pkg::BeatBits;
  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'hda7a_5eed;
  localparam int CycleLimit = 2_000_000;
  localparam int BeatToLlr = SoftLatency + 2;
  localparam int SameBufferGap = 4;
  localparam int RandomBursts = 400;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  rrs_cfg_t                             regs_cfg;
  rrs_llr_scaled_t  [LlrTableCount-1:0] regs_llr_scaled;
  logic                                 phy_data_valid;
  logic                                 phy_data_ready;
  logic             [     BeatBits-1:0] phy_data;
  logic                                 phy_data_last;
  logic                                 cmd_data_dout_valid;
  logic                                 data_cmd_dout_pop;
  rrs_dout_t                            cmd_data_dout;
  logic                                 cmd_data_flush;
  logic                                 data_sched_poll_valid;
  rrs_poll_result_t                     data_sched_poll;
  logic                                 data_sched_burst_end_valid;
  rrs_burst_end_t                       data_sched_burst_end;
  logic                                 data_sched_first_beat_valid;
  logic             [      CtxBits-1:0] data_sched_first_beat_ctx;
  logic                                 data_soft_start_valid;
  rrs_soft_start_t                      data_soft_start;
  logic                                 data_soft_beat_valid;
  logic             [     BeatBits-1:0] data_soft_beat;
  logic                                 soft_data_state_valid;
  logic             [ SoftBeatBits-1:0] soft_data_state;
  logic                                 llr_valid;
  logic             [  LlrBeatBits-1:0] llr_data;
  logic                                 llr_last;
  logic                                 llr_aborted;
  logic             [      TagBits-1:0] llr_tag;
  logic                                 llr_link_up;
  rrs_events_t                          data_regs_events;

  always #5 clk = ~clk;

  ryg_rrs_data u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_cfg                   (regs_cfg),
      .regs_llr_scaled            (regs_llr_scaled),
      .phy_data_valid             (phy_data_valid),
      .phy_data_ready             (phy_data_ready),
      .phy_data                   (phy_data),
      .phy_data_last              (phy_data_last),
      .cmd_data_dout_valid        (cmd_data_dout_valid),
      .data_cmd_dout_pop          (data_cmd_dout_pop),
      .cmd_data_dout              (cmd_data_dout),
      .cmd_data_flush             (cmd_data_flush),
      .data_sched_poll_valid      (data_sched_poll_valid),
      .data_sched_poll            (data_sched_poll),
      .data_sched_burst_end_valid (data_sched_burst_end_valid),
      .data_sched_burst_end       (data_sched_burst_end),
      .data_sched_first_beat_valid(data_sched_first_beat_valid),
      .data_sched_first_beat_ctx  (data_sched_first_beat_ctx),
      .data_soft_start_valid      (data_soft_start_valid),
      .data_soft_start            (data_soft_start),
      .data_soft_beat_valid       (data_soft_beat_valid),
      .data_soft_beat             (data_soft_beat),
      .soft_data_state_valid      (soft_data_state_valid),
      .soft_data_state            (soft_data_state),
      .llr_valid                  (llr_valid),
      .llr_data                   (llr_data),
      .llr_last                   (llr_last),
      .llr_aborted                (llr_aborted),
      .llr_tag                    (llr_tag),
      .llr_link_up                (llr_link_up),
      .data_regs_events           (data_regs_events)
  );

  ryg_rrs_soft_buf u_soft_buf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .data_soft_start_valid(data_soft_start_valid),
      .data_soft_start      (data_soft_start),
      .data_soft_beat_valid (data_soft_beat_valid),
      .data_soft_beat       (data_soft_beat),
      .cmd_data_flush       (cmd_data_flush),
      .soft_data_state_valid(soft_data_state_valid),
      .soft_data_state      (soft_data_state)
  );

  // ---------------------------------------------------------------------------
  // Expected outputs, each due in one cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    logic [LlrBeatBits-1:0] data;
    bit last;
    bit aborted;
    logic [TagBits-1:0] tag;
    bit check_data;
    bit soft_data;
  } llr_expect_t;

  typedef struct {
    longint due;
    rrs_poll_result_t poll;
  } poll_expect_t;

  typedef struct {
    longint due;
    rrs_burst_end_t burst_end;
  } end_expect_t;

  typedef struct {
    longint due;
    logic [CtxBits-1:0] ctx;
  } first_expect_t;

  llr_expect_t   llr_queue            [$];
  poll_expect_t  poll_queue           [$];
  end_expect_t   end_queue            [$];
  first_expect_t first_queue          [$];
  longint        stray_queue          [$];

  // Loops over the cells of a beat run to this variable rather than the
  // constant, which keeps the simulator from unrolling the model 64 times
  int            cells;

  longint        cycle = 0;
  int            errors = 0;
  int            llr_seen = 0;
  int            soft_llr_checked = 0;
  int            deliveries_seen = 0;

  task automatic fail(string message);
    errors++;
    $display("FAIL rrs-data cycle %0d: %s", cycle, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  function automatic string llr_diff(logic [LlrBeatBits-1:0] seen, logic [LlrBeatBits-1:0] want);
    for (int i = 0; i < cells; i++) begin
      logic signed [ChanLlrBits-1:0] seen_llr;
      logic signed [ChanLlrBits-1:0] want_llr;
      seen_llr = seen[5*i+:5];
      want_llr = want[5*i+:5];
      if (seen_llr !== want_llr) begin
        return $sformatf("cell %0d LLR %0d, expected %0d", i, seen_llr, want_llr);
      end
    end
    return "";
  endfunction

  always @(posedge clk) begin
    cycle++;
    #2;
    if (cycle > CycleLimit) $fatal(1, "cycle limit");
    if (!rst_n) begin
      if (phy_data_ready || llr_link_up || llr_valid) fail("ready, link or LLR high in reset");
    end else begin
      if (!phy_data_ready || !llr_link_up) fail("ready or link low outside reset");

      // LLR stream
      if ((llr_queue.size() != 0) && (llr_queue[0].due < cycle)) begin
        fail($sformatf("missing LLR beat due at %0d", llr_queue[0].due));
        void'(llr_queue.pop_front());
      end
      if (llr_valid) begin
        llr_seen++;
        if ((llr_queue.size() == 0) || (llr_queue[0].due != cycle)) begin
          fail("unexpected LLR beat");
        end else begin
          llr_expect_t item;
          item = llr_queue.pop_front();
          if (llr_last !== item.last || llr_aborted !== item.aborted || llr_tag !== item.tag) begin
            fail($sformatf(
                 "LLR last %b aborted %b tag %0d, expected %b %b %0d",
                 llr_last,
                 llr_aborted,
                 llr_tag,
                 item.last,
                 item.aborted,
                 item.tag
                 ));
          end
          if (item.check_data && (llr_data !== item.data)) begin
            fail(llr_diff(llr_data, item.data));
          end
          if (item.check_data && item.soft_data) soft_llr_checked++;
          if (llr_last) deliveries_seen++;
        end
      end

      // Poll results
      if ((poll_queue.size() != 0) && (poll_queue[0].due < cycle)) begin
        fail("missing poll result");
        void'(poll_queue.pop_front());
      end
      if (data_sched_poll_valid) begin
        if ((poll_queue.size() == 0) || (poll_queue[0].due != cycle)) begin
          fail("unexpected poll result");
        end else begin
          poll_expect_t item;
          item = poll_queue.pop_front();
          if (data_sched_poll !== item.poll) begin
            fail($sformatf("poll %p, expected %p", data_sched_poll, item.poll));
          end
        end
      end

      // Burst ends
      if ((end_queue.size() != 0) && (end_queue[0].due < cycle)) begin
        fail("missing burst end");
        void'(end_queue.pop_front());
      end
      if (data_sched_burst_end_valid) begin
        if ((end_queue.size() == 0) || (end_queue[0].due != cycle)) begin
          fail("unexpected burst end");
        end else begin
          end_expect_t item;
          item = end_queue.pop_front();
          if (data_sched_burst_end !== item.burst_end) begin
            fail($sformatf("burst end %p, expected %p", data_sched_burst_end, item.burst_end));
          end
        end
      end

      // First beats and delivery events
      if ((first_queue.size() != 0) && (first_queue[0].due < cycle)) begin
        fail("missing first beat report");
        void'(first_queue.pop_front());
      end
      if (data_sched_first_beat_valid != data_regs_events.delivery) begin
        fail("delivery event and first beat report differ");
      end
      if (data_sched_first_beat_valid) begin
        if ((first_queue.size() == 0) || (first_queue[0].due != cycle)) begin
          fail("unexpected first beat report");
        end else begin
          first_expect_t item;
          item = first_queue.pop_front();
          if (data_sched_first_beat_ctx !== item.ctx) fail("first beat context");
        end
      end

      // Stray beats
      if ((stray_queue.size() != 0) && (stray_queue[0] < cycle)) begin
        fail("missing stray beat event");
        void'(stray_queue.pop_front());
      end
      if (data_regs_events.stray_beat) begin
        if ((stray_queue.size() == 0) || (stray_queue[0] != cycle)) begin
          fail("unexpected stray beat event");
        end else begin
          void'(stray_queue.pop_front());
        end
      end
      begin
        rrs_events_t others;
        others            = data_regs_events;
        others.delivery   = 1'b0;
        others.stray_beat = 1'b0;
        if (others != '0) fail("event other than delivery or stray beat");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model: DOUT queue, current burst and soft states
  // ---------------------------------------------------------------------------
  typedef struct {
    bit centre;
    int delta;
    bit noisy;
  } cell_t;

  rrs_dout_t                         dout_queue     [          $];
  bit                                head_latched;
  logic            [ChanLlrBits-2:0] head_hard_llr;
  rrs_llr_scaled_t                   head_table;
  int                                beat_count;
  bit                                error_hold;
  bit                                pop_expected;
  bit                                flush_now;
  cell_t                             model_cell     [BufferCount] [CwBeatsMax][BeatBits];
  bit                                buffer_poisoned[BufferCount];
  longint                            last_soft_beat [BufferCount];

  // Pop and flush of the cycle before, as the walker's queue sees them
  task automatic step();
    latch_head();
    @(posedge clk);
    #1;
    if (flush_now) begin
      dout_queue.delete();
      head_latched = 1'b0;
      beat_count   = 0;
      error_hold   = 1'b0;
    end else if (pop_expected) begin
      void'(dout_queue.pop_front());
      head_latched = 1'b0;
    end
    flush_now      = 1'b0;
    pop_expected   = 1'b0;
    phy_data_valid = 1'b0;
    phy_data_last  = 1'b0;
    phy_data       = 'x;
    cmd_data_flush = 1'b0;
    show_head();
  endtask

  task automatic show_head();
    cmd_data_dout_valid = (dout_queue.size() != 0);
    cmd_data_dout       = (dout_queue.size() != 0) ? dout_queue[0] : '0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // The walker pushed a DOUT at the edge that opened this cycle
  task automatic push_dout(rrs_dout_t dout);
    dout_queue.push_back(dout);
    show_head();
  endtask

  // Values latched in the cycle a DOUT is first seen at the head
  task automatic latch_head();
    if ((dout_queue.size() != 0) && !head_latched) begin
      head_latched  = 1'b1;
      head_hard_llr = regs_cfg.hard_llr;
      head_table    = regs_llr_scaled[dout_queue[0].llr_table];
    end
  endtask

  // Checked at mid-cycle, after the beat and the flush of the cycle are driven
  always @(negedge clk) begin
    if (rst_n && (data_cmd_dout_pop !== pop_expected)) begin
      fail($sformatf("DOUT pop %b, expected %b", data_cmd_dout_pop, pop_expected));
    end
  end

  function automatic cell_t next_cell(cell_t old, bit value, rrs_soft_op_e op, int k);
    cell_t result;
    result = old;
    if (op == SoftInit) begin
      result = '{centre: value, delta: 0, noisy: 1'b0};
    end else if (!old.noisy && (value != old.centre)) begin
      if (k < 3) begin
        if (old.delta < 0) result.noisy = 1'b1;
        else if (old.delta < 3) result.delta = old.delta + 1;
      end else begin
        if (old.delta > 0) result.noisy = 1'b1;
        else if (old.delta > -3) result.delta = old.delta - 1;
      end
    end
    return result;
  endfunction

  // Channel LLR of one combined cell: the table value of its difference count
  // for centre 0, negated for centre 1, zero when noisy
  function automatic logic [ChanLlrBits-1:0] soft_llr(cell_t state, rrs_llr_scaled_t table_values);
    int value;
    if (state.noisy) return '0;
    value = $signed(table_values[state.delta+3]);
    if (state.centre) value = -value;
    return ChanLlrBits'(value);
  endfunction

  function automatic logic [ChanLlrBits-1:0] hard_llr(bit value, logic [ChanLlrBits-2:0] magnitude);
    int result;
    result = value ? -int'(magnitude) : int'(magnitude);
    return ChanLlrBits'(result);
  endfunction

  function automatic bit is_delivery(rrs_dout_kind_e kind);
    return (kind == DoutHard) || (kind == DoutSoftLast);
  endfunction

  function automatic bit is_soft(rrs_dout_kind_e kind);
    return (kind == DoutSoftFirst) || (kind == DoutSoftMid) || (kind == DoutSoftLast);
  endfunction

  // One beat from the PHY in this cycle, with its expected outcome
  task automatic drive_beat(logic [BeatBits-1:0] bits, bit last);
    latch_head();
    phy_data_valid = 1'b1;
    phy_data       = bits;
    phy_data_last  = last;
    if (cmd_data_flush || (dout_queue.size() == 0) || error_hold) begin
      stray_queue.push_back(cycle + 1);
    end else begin
      rrs_dout_t head;
      bit expected_last;
      bit length_error;
      bit done;
      logic [LlrBeatBits-1:0] data;
      head          = dout_queue[0];
      expected_last = (beat_count + 1) == int'(head.beats);
      length_error  = (last != expected_last);
      done          = last || expected_last;

      if (head.kind == DoutPoll) begin
        if (!length_error) begin
          poll_queue.push_back('{due: cycle + 1,
                               poll: '{
                                   fail: (bits[7:0] & regs_cfg.fail_mask) != 0,
                                   ready: (bits[7:0] & regs_cfg.ready_mask) == regs_cfg.ready_mask,
                                   die: head.die
                               }
                               });
        end
      end
      if (done && ((head.kind != DoutPoll) || length_error)) begin
        end_queue.push_back('{due: cycle + 1,
                            burst_end: '{
                                length_error: length_error,
                                kind: head.kind,
                                ctx: head.ctx,
                                die: head.die
                            }
                            });
      end
      if (is_delivery(head.kind) && (beat_count == 0)) begin
        first_queue.push_back('{due: cycle + 1, ctx: head.ctx});
      end

      // Soft state update of the beat
      if (is_soft(head.kind)) begin
        rrs_soft_op_e op;
        op = (head.kind == DoutSoftFirst) ? SoftInit :
            ((head.kind == DoutSoftLast) ? SoftFinal : SoftUpdate);
        for (int i = 0; i < cells; i++) begin
          cell_t state;
          state =
              next_cell(model_cell[head.buffer][beat_count][i], bits[i], op, int'(head.soft_index));
          if (op != SoftFinal) model_cell[head.buffer][beat_count][i] = state;
          data[5*i+:5] = soft_llr(state, head_table);
        end
        if (op == SoftInit) buffer_poisoned[head.buffer] = 1'b0;
        if (length_error && (op != SoftFinal)) buffer_poisoned[head.buffer] = 1'b1;
        last_soft_beat[head.buffer] = cycle;
      end else begin
        for (int i = 0; i < cells; i++) data[5*i+:5] = hard_llr(bits[i], head_hard_llr);
      end

      if (is_delivery(head.kind)) begin
        llr_queue.push_back(
            '{due: cycle + BeatToLlr, data: length_error ? '0 : data, last: done,
            aborted: length_error, tag: head.tag,
            check_data: length_error || (head.kind == DoutHard) || !buffer_poisoned[head.buffer],
            soft_data: !length_error && (head.kind == DoutSoftLast)});
      end

      if (length_error) error_hold = 1'b1;
      if (done) begin
        pop_expected = 1'b1;
        beat_count   = 0;
      end else begin
        beat_count++;
      end
    end
  endtask

  // Flush in this cycle: a delivery that has passed a beat and is still open
  // gets its closing beat behind the beats already taken
  task automatic drive_flush();
    latch_head();
    cmd_data_flush = 1'b1;
    flush_now      = 1'b1;
    if (head_latched && is_delivery(dout_queue[0].kind) && (beat_count != 0) && !error_hold) begin
      llr_queue.push_back('{due: cycle + BeatToLlr, data: '0, last: 1'b1, aborted: 1'b1,
                          tag: dout_queue[0].tag, check_data: 1'b1, soft_data: 1'b0});
    end
    if (head_latched && is_soft(
            dout_queue[0].kind
        ) && (beat_count != 0) && (dout_queue[0].kind != DoutSoftLast)) begin
      buffer_poisoned[dout_queue[0].buffer] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Burst drivers
  // ---------------------------------------------------------------------------
  function automatic rrs_dout_t make_dout(rrs_dout_kind_e kind, int beats, int tag, int buffer = 0,
                                          int k = 0, int llr_table = 0);
    rrs_dout_t dout;
    dout.kind       = kind;
    dout.soft_index = 3'(k);
    dout.ctx        = CtxBits'($urandom);
    dout.die        = DieBits'($urandom);
    dout.beats      = CwBeatBits'(beats);
    dout.buffer     = 1'(buffer);
    dout.tag        = TagBits'(tag);
    dout.llr_table  = LlrTableBits'(llr_table);
    return dout;
  endfunction

  // Pattern of the cell for the read at position p: cells walk through all
  // 128 combinations of the seven reads
  function automatic logic [BeatBits-1:0] pattern_beat(int beat, int position, int salt);
    logic [BeatBits-1:0] bits;
    for (int i = 0; i < cells; i++) begin
      int pattern;
      pattern = (salt < 0) ? $urandom_range(127) : (beat * BeatBits + i + salt) % 128;
      bits[i] = pattern[position];
    end
    return bits;
  endfunction

  // Beats of the head burst, the first count of them when count is given. A
  // length error is made by setting the last flag on beat last_at instead of
  // the final one, and last_at at or past the length drops the flag.
  task automatic send_beats(int beats, int max_gap, int position = -1, int salt = 0,
                            int last_at = -1, int count = -1);
    if (count < 0) count = beats;
    for (int beat = 0; beat < count; beat++) begin
      logic [BeatBits-1:0] bits;
      bit last;
      bits = (position < 0) ? {$urandom, $urandom} : pattern_beat(beat, position, salt);
      if (last_at < 0) last = (beat == beats - 1);
      else last = (beat == last_at);
      drive_beat(bits, last);
      step();
      if ((last_at >= 0) && (beat == last_at)) break;
      if ((max_gap != 0) && (beat < count - 1) && ($urandom_range(3) == 0)) begin
        idle($urandom_range(1, max_gap));
      end
    end
  endtask

  task automatic run_burst(rrs_dout_t dout, int lead, int max_gap);
    push_dout(dout);
    idle(lead);
    send_beats(int'(dout.beats), max_gap);
  endtask

  task automatic wait_soft_gap(int buffer);
    while ((cycle - last_soft_beat[buffer]) < SameBufferGap) step();
  endtask

  // The seven reads of one soft attempt in their order, then nothing else
  task automatic run_soft_attempt(int buffer, int beats, int salt, int tag, int llr_table,
                                  int max_gap);
    for (int position = 0; position < SoftReads; position++) begin
      rrs_dout_kind_e kind;
      kind = (position == 0) ? DoutSoftFirst :
          ((position == SoftReads - 1) ? DoutSoftLast : DoutSoftMid);
      wait_soft_gap(buffer);
      push_dout(make_dout(kind, beats, tag, buffer, int'(SoftOrder[position]), llr_table));
      idle($urandom_range(1, 2));
      send_beats(beats, max_gap, position, salt);
    end
  endtask

  task automatic drain();
    idle(BeatToLlr + 4);
    if ((llr_queue.size() + poll_queue.size() + end_queue.size() + first_queue.size() +
         stray_queue.size()) != 0) begin
      fail("expected outputs still due after drain");
    end
    if (dout_queue.size() != 0) fail("DOUT left in the queue after drain");
  endtask

  task automatic set_tables(bit extremes);
    for (int t = 0; t < LlrTableCount; t++) begin
      for (int d = 0; d < SoftDeltas; d++) begin
        int value;
        value = $urandom_range(30) - 15;
        if (extremes) value = ((t + d) % 3 == 0) ? 15 : (((t + d) % 3 == 1) ? -15 : 0);
        regs_llr_scaled[t][d] = ChanLlrBits'(value);
      end
    end
  endtask

  task automatic end_reset();
    rst_n = 1'b1;
    for (int b = 0; b < BufferCount; b++) begin
      buffer_poisoned[b] = 1'b1;
      last_soft_beat[b]  = -100;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // A poll DOUT and its beat in the first cycle after reset
  task automatic test_first_cycle();
    rst_n = 1'b0;
    idle(3);
    end_reset();
    push_dout(make_dout(DoutPoll, 1, 0));
    drive_beat(64'h40, 1'b1);
    step();
    drain();
  endtask

  task automatic test_polls();
    logic [7:0] masks[4] = '{8'h40, 8'h00, 8'hc1, 8'hff};
    foreach (masks[m]) begin
      regs_cfg.ready_mask = masks[m];
      regs_cfg.fail_mask  = masks[(m+1)%4];
      for (int n = 0; n < 24; n++) begin
        rrs_dout_t dout;
        logic [7:0] status;
        dout   = make_dout(DoutPoll, 1, 0);
        status = (n < 8) ? (8'h1 << n) : 8'($urandom);
        if (n == 8) status = masks[m];
        push_dout(dout);
        idle($urandom_range(1));
        drive_beat({{(BeatBits - 8) {1'b1}}, status}, 1'b1);
        step();
      end
    end
    regs_cfg.ready_mask = 8'h40;
    regs_cfg.fail_mask  = 8'h01;
    drain();
  endtask

  task automatic test_hard();
    int lengths[6] = '{1, 2, 5, 17, 639, 640};
    int magnitudes[3] = '{0, 7, 15};
    foreach (lengths[n]) begin
      regs_cfg.hard_llr = 4'(magnitudes[n%3]);
      run_burst(make_dout(DoutHard, lengths[n], n), $urandom_range(0, 2), (n % 2) * 3);
    end
    drain();

    // HARD_LLR changes after the DOUT reached the head, so the old value holds
    regs_cfg.hard_llr = 4'd9;
    push_dout(make_dout(DoutHard, 4, 3));
    step();
    regs_cfg.hard_llr = 4'd2;
    send_beats(4, 0);
    drain();

    // Back to back: the next DOUT waits in the queue behind the current one
    push_dout(make_dout(DoutHard, 3, 4));
    push_dout(make_dout(DoutHard, 2, 5));
    send_beats(3, 0);
    regs_cfg.hard_llr = 4'd11;
    send_beats(2, 0);
    drain();
  endtask

  // Soft attempts on both buffers, alternating operation by operation, with
  // a scaled table at the limits and a hard burst at once after each final
  task automatic test_soft();
    set_tables(1'b1);
    run_soft_attempt(0, 640, 0, 6, 1, 0);
    drain();
    run_soft_attempt(1, 3, 5, 7, 2, 2);
    push_dout(make_dout(DoutHard, 5, 8));
    send_beats(5, 0);
    drain();

    set_tables(1'b0);
    for (int position = 0; position < SoftReads; position++) begin
      rrs_dout_kind_e kind;
      kind = (position == 0) ? DoutSoftFirst :
          ((position == SoftReads - 1) ? DoutSoftLast : DoutSoftMid);
      for (int b = 0; b < BufferCount; b++) begin
        wait_soft_gap(b);
        push_dout(make_dout(kind, 37 + b, 9 + b, b, int'(SoftOrder[position]), 3 - b));
        send_beats(37 + b, 1, position, 11 * b);
      end
    end
    push_dout(make_dout(DoutHard, 4, 12));
    send_beats(4, 0);
    drain();
  endtask

  // Early and missing last flags, with the beats behind them stray until the
  // flush, then normal traffic again
  task automatic test_length_errors();
    rrs_dout_kind_e kinds[3] = '{DoutHard, DoutPoll, DoutSoftLast};
    set_tables(1'b0);

    // Early last on beat 2 of 5 and missing last on beat 5 of 5
    foreach (kinds[n]) begin
      int beats;
      beats = (kinds[n] == DoutPoll) ? 1 : 5;
      if (kinds[n] == DoutSoftLast) begin
        for (int position = 0; position < SoftReads - 1; position++) begin
          rrs_dout_kind_e kind;
          kind = (position == 0) ? DoutSoftFirst : DoutSoftMid;
          wait_soft_gap(0);
          push_dout(make_dout(kind, beats, 0, 0, int'(SoftOrder[position]), 0));
          send_beats(beats, 0, position, 3);
        end
        wait_soft_gap(0);
      end
      push_dout(make_dout(kinds[n], beats, 13, 0, 6, 0));
      push_dout(make_dout(DoutHard, 3, 14));
      if (kinds[n] == DoutPoll) send_beats(beats, 0, -1, 0, 5);
      else send_beats(beats, 0, (kinds[n] == DoutSoftLast) ? 6 : -1, 3, 2);
      send_beats(3, 0);
      idle(2);
      drive_flush();
      step();
      drain();
      run_burst(make_dout(DoutHard, 2, 15), 1, 0);
      drain();

      if (kinds[n] == DoutSoftLast) begin
        for (int position = 0; position < SoftReads - 1; position++) begin
          rrs_dout_kind_e kind;
          kind = (position == 0) ? DoutSoftFirst : DoutSoftMid;
          wait_soft_gap(0);
          push_dout(make_dout(kind, beats, 0, 0, int'(SoftOrder[position]), 0));
          send_beats(beats, 0, position, 3);
        end
        wait_soft_gap(0);
      end
      if (kinds[n] != DoutPoll) begin
        push_dout(make_dout(kinds[n], beats, 1, 0, 6, 0));
        send_beats(beats, 0, (kinds[n] == DoutSoftLast) ? 6 : -1, 3, beats);
        send_beats(2, 0);
        drive_flush();
        step();
        drain();
      end
    end

    // A soft update cut short
    wait_soft_gap(1);
    push_dout(make_dout(DoutSoftFirst, 6, 0, 1, 3, 0));
    send_beats(6, 0, 0, 1, 3);
    idle(1);
    drive_flush();
    step();
    drain();
  endtask

  task automatic test_stray();
    for (int n = 0; n < 5; n++) begin
      drive_beat({$urandom, $urandom}, n[0]);
      step();
    end
    idle(3);
    run_burst(make_dout(DoutHard, 2, 2), 0, 0);
    drive_beat({$urandom, $urandom}, 1'b1);
    step();
    drain();
  endtask

  task automatic test_flush();
    set_tables(1'b0);

    // Hard delivery cut mid-burst, with a beat in the flush cycle
    push_dout(make_dout(DoutHard, 20, 3));
    send_beats(20, 1, -1, 0, -1, 8);
    drive_flush();
    drive_beat({$urandom, $urandom}, 1'b0);
    step();
    drain();

    // Cut before the first beat: nothing is sent
    push_dout(make_dout(DoutHard, 20, 4));
    idle(3);
    drive_flush();
    step();
    drain();

    // Flush in the cycle after the last beat: the delivery is complete
    push_dout(make_dout(DoutHard, 3, 5));
    send_beats(3, 0);
    drive_flush();
    step();
    drain();

    // Flush at the first beat's next cycle and a queued DOUT dropped with it
    push_dout(make_dout(DoutHard, 3, 6));
    push_dout(make_dout(DoutHard, 3, 7));
    send_beats(3, 0, -1, 0, -1, 1);
    drive_flush();
    step();
    drain();

    // Soft final cut mid-burst
    for (int position = 0; position < SoftReads; position++) begin
      rrs_dout_kind_e kind;
      kind = (position == 0) ? DoutSoftFirst :
          ((position == SoftReads - 1) ? DoutSoftLast : DoutSoftMid);
      wait_soft_gap(1);
      push_dout(make_dout(kind, 30, 8, 1, int'(SoftOrder[position]), 2));
      if (position == SoftReads - 1) begin
        send_beats(30, 0, position, 21, -1, 11);
        drive_flush();
        step();
      end else begin
        send_beats(30, 0, position, 21);
      end
    end
    drain();

    // Soft final cut after its first beat, so the soft buffer sees the start,
    // the beat and the flush in one cycle
    for (int position = 0; position < SoftReads; position++) begin
      rrs_dout_kind_e kind;
      kind = (position == 0) ? DoutSoftFirst :
          ((position == SoftReads - 1) ? DoutSoftLast : DoutSoftMid);
      wait_soft_gap(0);
      push_dout(make_dout(kind, 9, 10, 0, int'(SoftOrder[position]), 1));
      if (position == SoftReads - 1) begin
        send_beats(9, 0, position, 2, -1, 1);
        drive_flush();
        step();
      end else begin
        send_beats(9, 0, position, 2);
      end
    end
    drain();

    // Soft update cut mid-burst, and the attempt run again from read 3
    wait_soft_gap(1);
    push_dout(make_dout(DoutSoftFirst, 30, 0, 1, 3, 2));
    send_beats(30, 0, 0, 4);
    wait_soft_gap(1);
    push_dout(make_dout(DoutSoftMid, 30, 0, 1, 2, 2));
    send_beats(30, 0, 1, 4, -1, 12);
    drive_flush();
    step();
    run_soft_attempt(1, 30, 9, 9, 2, 1);
    drain();
  endtask

  // Reset in the middle of a hard delivery, then a burst whose DOUT and first
  // beat come in the first cycle after reset
  task automatic test_reset();
    push_dout(make_dout(DoutHard, 40, 1));
    send_beats(40, 0, -1, 0, -1, 10);
    model_reset();
    idle(3);
    end_reset();
    push_dout(make_dout(DoutHard, 6, 2));
    send_beats(6, 0);
    drain();

    // Reset in the final read of a soft attempt, then a new attempt
    for (int position = 0; position < SoftReads - 1; position++) begin
      rrs_dout_kind_e kind;
      kind = (position == 0) ? DoutSoftFirst : DoutSoftMid;
      wait_soft_gap(1);
      push_dout(make_dout(kind, 16, 0, 1, int'(SoftOrder[position]), 0));
      send_beats(16, 0, position, 7);
    end
    wait_soft_gap(1);
    push_dout(make_dout(DoutSoftLast, 16, 3, 1, 6, 0));
    send_beats(16, 0, SoftReads - 1, 7, -1, 5);
    model_reset();
    idle(2);
    end_reset();
    run_soft_attempt(1, 16, 13, 4, 0, 1);
    drain();
  endtask

  task automatic model_reset();
    rst_n = 1'b0;
    llr_queue.delete();
    poll_queue.delete();
    end_queue.delete();
    first_queue.delete();
    stray_queue.delete();
    dout_queue.delete();
    head_latched = 1'b0;
    beat_count   = 0;
    error_hold   = 1'b0;
    pop_expected = 1'b0;
    show_head();
  endtask

  // Random polls and hard deliveries with gaps, errors and flushes
  task automatic test_random();
    int soft_position = 0;
    int soft_buffer = 0;
    int soft_beats = 20;
    set_tables(1'b0);
    for (int n = 0; n < RandomBursts; n++) begin
      rrs_dout_kind_e kind;
      int beats;
      int choice;
      kind = ($urandom_range(2) == 0) ? DoutPoll : DoutHard;
      beats = (kind == DoutPoll) ? 1 : $urandom_range(1, 24);
      regs_cfg.hard_llr = 4'($urandom);
      push_dout(make_dout(kind, beats, n));
      idle($urandom_range(2));
      choice = $urandom_range(19);
      if (choice == 0) begin
        send_beats(beats, 2, -1, 0, $urandom_range(beats));
        drive_flush();
        step();
      end else if (choice == 1) begin
        send_beats(beats, 2, -1, 0, -1, $urandom_range(beats));
        drive_flush();
        if ($urandom_range(1) == 0) drive_beat({$urandom, $urandom}, 1'b0);
        step();
      end else begin
        send_beats(beats, 2);
      end
      if ($urandom_range(9) == 0) begin
        drive_beat({$urandom, $urandom}, $urandom_range(1));
        step();
      end

      // A soft read of the running attempt now and then
      if ($urandom_range(3) == 0) begin
        rrs_dout_kind_e soft_kind;
        soft_kind = (soft_position == 0) ? DoutSoftFirst :
            ((soft_position == SoftReads - 1) ? DoutSoftLast : DoutSoftMid);
        wait_soft_gap(soft_buffer);
        push_dout(
            make_dout(
            soft_kind, soft_beats, n, soft_buffer, int'(SoftOrder[soft_position]), soft_buffer * 2
            ));
        idle($urandom_range(1));
        send_beats(soft_beats, 2, soft_position, -1);
        soft_position++;
        if (soft_position == SoftReads) begin
          soft_position = 0;
          soft_buffer   = 1 - soft_buffer;
          soft_beats    = $urandom_range(1, 64);
        end
      end
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(Seed));
    cells               = BeatBits;
    regs_cfg            = '0;
    regs_cfg.ready_mask = 8'h40;
    regs_cfg.fail_mask  = 8'h01;
    regs_cfg.hard_llr   = 4'd6;
    set_tables(1'b0);
    phy_data_valid = 1'b0;
    phy_data_last  = 1'b0;
    phy_data       = '0;
    cmd_data_flush = 1'b0;
    flush_now      = 1'b0;
    pop_expected   = 1'b0;
    head_latched   = 1'b0;
    beat_count     = 0;
    error_hold     = 1'b0;
    show_head();
    for (int b = 0; b < BufferCount; b++) begin
      for (int beat = 0; beat < CwBeatsMax; beat++) begin
        for (int i = 0; i < cells; i++) begin
          model_cell[b][beat][i] = '{centre: 1'b0, delta: 0, noisy: 1'b0};
        end
      end
    end
    @(posedge clk);
    #1;
    idle(2);

    test_first_cycle();
    test_polls();
    test_hard();
    test_soft();
    test_length_errors();
    test_stray();
    test_flush();
    test_reset();
    test_random();
    drain();

    $display("rrs-data LLR beats %0d, soft beats checked %0d, deliveries %0d", llr_seen,
             soft_llr_checked, deliveries_seen);
    if (errors != 0) begin
      $display("FAIL rrs-data %0d errors", errors);
      $fatal(1, "failed");
    end
    $display("PASS rrs-data");
    $finish;
  end

endmodule
