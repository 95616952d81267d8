// =============================================================================
// tb_rrs_soft_buf.sv
// Unit testbench of the soft buffers
// =============================================================================

module tb_rrs_soft_buf;

  import ryg_pkg::BeatBits;
  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h50f7_b0f1;
  localparam int RandomAttempts = 40;
  localparam int CycleLimit = 2_000_000;
  localparam int SameBufferGap = 4;
  localparam int PatternCount = 128;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               data_soft_start_valid;
  rrs_soft_start_t                    data_soft_start;
  logic                               data_soft_beat_valid;
  logic            [    BeatBits-1:0] data_soft_beat;
  logic                               cmd_data_flush;
  logic                               soft_data_state_valid;
  logic            [SoftBeatBits-1:0] soft_data_state;

  always #5 clk = ~clk;

  ryg_rrs_soft_buf u_dut (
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
  // Reference model of the soft state, from the soft state rules
  // ---------------------------------------------------------------------------
  typedef struct {
    bit centre;
    int delta;
    bit noisy;
  } cell_t;

  typedef struct {
    longint due;
    logic [SoftBeatBits-1:0] state;
    bit check_data;
  } expect_t;

  cell_t   model_cell          [BufferCount] [CwBeatsMax][BeatBits];
  bit      buffer_poisoned     [BufferCount];
  int      last_beat_cycle     [BufferCount];
  expect_t expect_queue        [          $];

  // Loops over the cells of a beat run to this variable rather than the
  // constant, which keeps the simulator from unrolling the model 64 times
  int      cells;

  longint  cycle = 0;
  int      errors = 0;
  int      outputs_seen = 0;
  int      outputs_checked = 0;

  function automatic cell_t next_cell(cell_t old, bit value, rrs_soft_op_e op, int k);
    cell_t result;
    result = old;
    if (op == SoftInit) begin
      result.centre = value;
      result.delta  = 0;
      result.noisy  = 1'b0;
    end else if (!old.noisy && (value != old.centre)) begin
      if (k < int'(SoftCentre)) begin
        if (old.delta < 0) result.noisy = 1'b1;
        else if (old.delta < 3) result.delta = old.delta + 1;
      end else begin
        if (old.delta > 0) result.noisy = 1'b1;
        else if (old.delta > -3) result.delta = old.delta - 1;
      end
    end
    return result;
  endfunction

  function automatic logic [SoftStateBits-1:0] encode_cell(cell_t state);
    logic [2:0] code;
    code = state.noisy ? 3'b100 : 3'(state.delta);
    return {state.centre, code};
  endfunction

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  task automatic fail(string message);
    errors++;
    $display("FAIL rrs-soft cycle %0d: %s", cycle, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycle++;
    #2;
    if (cycle > CycleLimit) $fatal(1, "cycle limit");
    if (rst_n) begin
      if ((expect_queue.size() != 0) && (expect_queue[0].due < cycle)) begin
        fail($sformatf("missing state output due at cycle %0d", expect_queue[0].due));
        void'(expect_queue.pop_front());
      end
      if (soft_data_state_valid) begin
        outputs_seen++;
        if ((expect_queue.size() == 0) || (expect_queue[0].due != cycle)) begin
          fail("state output with no SoftFinal beat four cycles before");
        end else begin
          expect_t item;
          item = expect_queue.pop_front();
          if (item.check_data) begin
            outputs_checked++;
            if (soft_data_state !== item.state) begin
              for (int i = 0; i < cells; i++) begin
                if (soft_data_state[4*i+:4] !== item.state[4*i+:4]) begin
                  fail($sformatf(
                       "cell %0d state %b, expected %b",
                       i,
                       soft_data_state[4*i+:4],
                       item.state[4*i+:4]
                       ));
                  break;
                end
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic step();
    @(posedge clk);
    #1;
    data_soft_start_valid = 1'b0;
    data_soft_beat_valid  = 1'b0;
    data_soft_beat        = 'x;
    cmd_data_flush        = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  // Bits of the cell for the read at position p of the attempt: every cell
  // walks a pattern number through all 128 combinations of the seven reads
  function automatic bit pattern_bit(int pattern, int position);
    return pattern[position];
  endfunction

  typedef enum int {
    CutNone,
    CutFlush,
    CutShort,
    CutReset
  } cut_e;

  // Runs one operation. cut_at below the length ends it early: with a flush in
  // the cycle of beat cut_at, or by passing only cut_at beats.
  task automatic run_op(int buffer, int position, int beats, int salt, int max_gap, int lead,
                        cut_e cut = CutNone, int cut_at = -1);
    int k;
    rrs_soft_op_e op;
    int sent;
    int gap;
    bit cut_done;
    k  = int'(SoftOrder[position]);
    op = (position == 0) ? SoftInit : ((position == SoftReads - 1) ? SoftFinal : SoftUpdate);

    // Same-buffer spacing
    while ((cycle - last_beat_cycle[buffer]) < SameBufferGap) step();

    // Start, possibly ahead of the first beat
    data_soft_start_valid = 1'b1;
    data_soft_start = '{op: op, buffer: 1'(buffer), soft_index: 3'(k), beats: 10'(beats)};
    repeat (lead) step();

    sent = 0;
    cut_done = 1'b0;
    while (sent < beats && !cut_done) begin
      logic [BeatBits-1:0] bits;
      logic [SoftBeatBits-1:0] state;
      if (((cut == CutShort) || (cut == CutReset)) && (sent == cut_at)) begin
        cut_done = 1'b1;
        if (cut == CutReset) begin
          rst_n = 1'b0;
          expect_queue.delete();
        end
        break;
      end
      for (int i = 0; i < cells; i++) begin
        int pattern;
        pattern = (sent * BeatBits + i + salt) % PatternCount;
        if (salt < 0) pattern = $urandom_range(PatternCount - 1);
        bits[i] = pattern_bit(pattern, position);
        model_cell[buffer][sent][i] = next_cell(model_cell[buffer][sent][i], bits[i], op, k);
        state[4*i+:4] = encode_cell(model_cell[buffer][sent][i]);
      end
      data_soft_beat_valid = 1'b1;
      data_soft_beat = bits;
      if ((cut == CutFlush) && (sent == cut_at)) begin
        cmd_data_flush = 1'b1;
        cut_done = 1'b1;
      end
      if (op == SoftFinal) begin
        expect_queue.push_back('{due: cycle + SoftLatency, state: state,
                               check_data: !buffer_poisoned[buffer]});
      end
      last_beat_cycle[buffer] = int'(cycle);
      sent++;
      step();
      gap = (max_gap == 0) ? 0 : (($urandom_range(3) == 0) ? $urandom_range(max_gap) : 0);
      repeat (gap) step();
    end

    // A cut Init or Update leaves the buffer undefined until the next Init
    if (op == SoftInit) buffer_poisoned[buffer] = 1'b0;
    if (cut_done && (op != SoftFinal) && (sent < beats)) buffer_poisoned[buffer] = 1'b1;
  endtask

  task automatic run_attempt(int buffer, int beats, int salt, int max_gap);
    for (int position = 0; position < SoftReads; position++) begin
      run_op(buffer, position, beats, salt, max_gap, $urandom_range(1) * $urandom_range(3));
      idle($urandom_range(2));
    end
  endtask

  task automatic drain();
    idle(SoftLatency + 4);
    if (expect_queue.size() != 0) fail("state outputs still due after drain");
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    expect_queue.delete();
    idle(3);
    rst_n = 1'b1;
    for (int b = 0; b < BufferCount; b++) begin
      buffer_poisoned[b] = 1'b1;
      last_beat_cycle[b] = -100;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_lengths();
    int lengths[5] = '{1, 2, 3, 639, 640};
    foreach (lengths[n]) begin
      run_attempt(n % 2, lengths[n], n * 17, 0);
      drain();
      run_attempt((n + 1) % 2, lengths[n], n * 29 + 5, 3);
      drain();
    end
    $display("rrs-soft lengths done, %0d states checked", outputs_checked);
  endtask

  // Two attempts whose operations alternate between the buffers, the next
  // operation starting in the cycle after the other buffer's last beat
  task automatic test_interleaved(int beats_a, int beats_b, int max_gap);
    for (int position = 0; position < SoftReads; position++) begin
      run_op(0, position, beats_a, 3, max_gap, 0);
      run_op(1, position, beats_b, 71, max_gap, 0);
    end
    drain();
  endtask

  // Random bits in every cell, random lengths and spacing
  task automatic test_random();
    for (int n = 0; n < RandomAttempts; n++) begin
      int beats[BufferCount];
      int position[BufferCount];
      for (int b = 0; b < BufferCount; b++) begin
        beats[b] = ($urandom_range(3) == 0) ? $urandom_range(1, 8) : $urandom_range(1, CwBeatsMax);
        position[b] = 0;
      end
      while (position[0] < SoftReads || position[1] < SoftReads) begin
        int b;
        b = $urandom_range(1);
        if (position[b] >= SoftReads) b = 1 - b;
        run_op(b, position[b], beats[b], -1, 4, $urandom_range(2));
        position[b]++;
        idle($urandom_range(1));
      end
    end
    drain();
  endtask

  // A flush that cuts the final read keeps the states of the beats passed up
  // to and including its cycle. One that cuts an update stops every write of
  // that operation in its cycle.
  task automatic test_flush();
    int beats;
    int cut_at;
    beats = 40;

    // Final read cut
    for (int position = 0; position < SoftReads - 1; position++) begin
      run_op(0, position, beats, 11, 2, 0);
    end
    run_op(0, SoftReads - 1, beats, 11, 2, 0, CutFlush, 17);
    drain();

    // Update cut, then writes of that buffer are watched
    run_op(1, 0, beats, 5, 0, 0);
    fork
      begin
        run_op(1, 1, beats, 5, 1, 0, CutFlush, 9);
      end
      begin
        wait (cmd_data_flush === 1'b1);
        #1;
        for (int n = 0; n < 12; n++) begin
          if (u_dut.ram_write[1]) fail("write of a cut operation after its flush");
          @(posedge clk);
          #1;
        end
      end
    join
    drain();

    // The buffer cut above starts over, and a completed operation whose
    // writes are still in flight survives a flush right after its last beat
    run_op(1, 0, beats, 9, 0, 0);
    run_op(1, 1, beats, 9, 0, 0);
    cmd_data_flush = 1'b1;
    step();
    for (int position = 2; position < SoftReads; position++) begin
      run_op(1, position, beats, 9, 0, 0);
    end
    drain();

    // Flush at the first beat of an odd length and on its last beat
    for (int position = 0; position < SoftReads; position++) begin
      run_op(0, position, 7, 2, 0, 0, (position == 3) ? CutFlush : CutNone, 6);
    end
    drain();
    for (int position = 0; position < SoftReads; position++) begin
      run_op(1, position, 5, 2, 0, 0);
    end
    drain();
    cut_at = 0;
    run_op(0, 0, 9, 2, 0, 0, CutFlush, cut_at);
    drain();
  endtask

  // An operation cut short by the next start, as after a length error
  task automatic test_short();
    run_op(0, 0, 30, 1, 0, 0);
    run_op(0, 1, 30, 1, 0, 0, CutShort, 13);
    for (int position = 0; position < SoftReads; position++) begin
      run_op(1, position, 30, 8, 1, 0);
    end
    drain();
    for (int position = 0; position < SoftReads; position++) begin
      run_op(0, position, 12, 4, 1, 0);
    end
    drain();
  endtask

  // Reset in the middle of a final read, then a start in the first cycle
  task automatic test_reset();
    for (int position = 0; position < SoftReads - 1; position++) begin
      run_op(0, position, 64, 6, 0, 0);
    end
    run_op(0, SoftReads - 1, 64, 6, 0, 0, CutReset, 20);
    idle(2);
    rst_n = 1'b1;
    for (int b = 0; b < BufferCount; b++) begin
      buffer_poisoned[b] = 1'b1;
      last_beat_cycle[b] = -100;
    end

    // The attempt starts in the first cycle after reset
    for (int position = 0; position < SoftReads; position++) begin
      run_op(0, position, 20, 3, 0, 0);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(Seed));
    cells                 = BeatBits;
    data_soft_start_valid = 1'b0;
    data_soft_start       = '0;
    data_soft_beat_valid  = 1'b0;
    data_soft_beat        = '0;
    cmd_data_flush        = 1'b0;
    for (int b = 0; b < BufferCount; b++) begin
      for (int beat = 0; beat < CwBeatsMax; beat++) begin
        for (int i = 0; i < cells; i++) begin
          model_cell[b][beat][i] = '{centre: 1'b0, delta: 0, noisy: 1'b0};
        end
      end
    end
    @(posedge clk);
    #1;
    apply_reset();

    test_lengths();
    $display("rrs-soft cycle %0d: %s", cycle, "test_interleaved");
    test_interleaved(1, 1, 0);
    test_interleaved(2, 3, 0);
    test_interleaved(640, 639, 2);
    $display("rrs-soft cycle %0d: %s", cycle, "test_flush");
    test_flush();
    $display("rrs-soft cycle %0d: %s", cycle, "test_short");
    test_short();
    $display("rrs-soft cycle %0d: %s", cycle, "test_random");
    test_random();
    $display("rrs-soft cycle %0d: %s", cycle, "test_reset");
    test_reset();
    drain();

    $display("rrs-soft states seen %0d, checked %0d", outputs_seen, outputs_checked);
    if (errors != 0) begin
      $display("FAIL rrs-soft %0d errors", errors);
      $fatal(1, "failed");
    end
    $display("PASS rrs-soft");
    $finish;
  end

endmodule
