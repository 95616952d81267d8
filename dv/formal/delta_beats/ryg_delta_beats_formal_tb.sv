// =============================================================================
// ryg_delta_beats_formal_tb.sv
// Random stimulus for the delta beat accounting proof wrapper
// =============================================================================

module ryg_delta_beats_formal_tb
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
#(
    parameter int unsigned Cycles = 200000,
    parameter int unsigned Seed   = 1
);

  logic                            clk;
  logic                            rst_n;
  logic                            stop;
  logic                            ctx_request;
  read_ctx_t                       ctx_value;
  logic                            dout_request;
  logic                            beat_valid_in;
  logic      [       BeatBits-1:0] beat_data_in;
  logic                            beat_last_in;
  logic                            set_ready;
  logic      [                1:0] map_ready;
  logic                            window_free;
  logic                            window_alloc_buffer;
  logic                            window_current_buffer;
  logic      [UpdateCountBits-1:0] update_level;
  logic      [RecordCountBits-1:0] record_level;
  logic      [  ClassWordBits-1:0] class_data;
  logic                            track_request;
  logic                            dout_start;
  logic                            read_good;
  logic                            read_failed;
  logic                            two_in_flight;
  logic                            tracked_done;
  logic                            flushed_entries;

  ryg_delta_beats_formal u_formal (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stop                 (stop),
      .ctx_request          (ctx_request),
      .ctx_value            (ctx_value),
      .dout_request         (dout_request),
      .beat_valid_in        (beat_valid_in),
      .beat_data_in         (beat_data_in),
      .beat_last_in         (beat_last_in),
      .set_ready            (set_ready),
      .map_ready            (map_ready),
      .window_free          (window_free),
      .window_alloc_buffer  (window_alloc_buffer),
      .window_current_buffer(window_current_buffer),
      .update_level         (update_level),
      .record_level         (record_level),
      .class_data           (class_data),
      .track_request        (track_request),
      .dout_start           (dout_start),
      .read_good            (read_good),
      .read_failed          (read_failed),
      .two_in_flight        (two_in_flight),
      .tracked_done         (tracked_done),
      .flushed_entries      (flushed_entries)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // PHY model
  // ---------------------------------------------------------------------------
  // A DOUT starts a burst of the context's page_beats beats with random gaps.
  // Now and then the last flag comes early or not at all, a DOUT is asked for
  // while a burst still runs, or a beat arrives with no burst outstanding.
  int unsigned beats_left = 0;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      beats_left <= 0;
    end else if (dout_start) begin
      beats_left <= int'(u_formal.ctx_q.page_beats);
    end else if (beat_valid_in && (beats_left != 0)) begin
      beats_left <= beat_last_in ? 0 : beats_left - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Weights change every 1,024 cycles, so that the path runs full, sparse,
  // with long and short pages and with every credit condition. Inputs change
  // on the falling edge.
  int unsigned gap_percent;
  int unsigned long_percent;
  int unsigned ready_percent;
  int unsigned error_percent;
  int unsigned stop_range;
  int unsigned tracked_entries = 0;
  int unsigned good_reads = 0;
  int unsigned failed_reads = 0;
  int unsigned overlap_cycles = 0;
  int unsigned flushes = 0;
  int unsigned resets = 0;
  int unsigned failed_answered = 0;
  int unsigned stop_delay = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [BeatIndexBits-1:0] draw_beats();
    if (chance(long_percent)) begin
      return BeatIndexBits'(ShortPageBeats);
    end
    return BeatIndexBits'(1 + $urandom_range(3));
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n                 = 1'b0;
    stop                  = 1'b0;
    ctx_request           = 1'b0;
    ctx_value             = '0;
    dout_request          = 1'b0;
    beat_valid_in         = 1'b0;
    beat_data_in          = '0;
    beat_last_in          = 1'b0;
    set_ready             = 1'b0;
    map_ready             = '0;
    window_free           = 1'b0;
    window_alloc_buffer   = 1'b0;
    window_current_buffer = 1'b0;
    update_level          = '0;
    record_level          = '0;
    class_data            = '0;
    track_request         = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 1024) == 0) begin
        gap_percent   = $urandom_range(40);
        long_percent  = $urandom_range(100);
        ready_percent = 70 + $urandom_range(30);
        error_percent = $urandom_range(3);
        stop_range    = 200 + $urandom_range(2000);
      end
      @(negedge clk);
      rst_n = ($urandom_range(49999) != 0);
      resets += int'(!rst_n);

      // Stops at random, and 1 to 8 cycles after every length error as the
      // sweep controller answers it
      if (failed_reads != failed_answered) begin
        failed_answered = failed_reads;
        stop_delay      = 1 + $urandom_range(7);
      end
      stop = ($urandom_range(stop_range) == 0) || (stop_delay == 1);
      if (stop_delay != 0) stop_delay--;

      // Context and DOUT
      ctx_request = chance(30);
      for (int unsigned word = 0; word < ($bits(read_ctx_t) + 31) / 32; word++) begin
        ctx_value[word*32+:32] = $urandom();
      end
      ctx_value.page_beats = draw_beats();
      dout_request = (beats_left == 0) ? chance(80) : chance(error_percent);

      // Beats of the outstanding burst, or a stray one
      if (beats_left != 0) begin
        beat_valid_in = !chance(gap_percent);
        beat_last_in  = (beats_left == 1);
        if (chance(error_percent)) begin
          beat_last_in = !beat_last_in;
        end
      end else begin
        beat_valid_in = ($urandom_range(999) == 0);
        beat_last_in  = chance(50);
      end
      beat_data_in          = {$urandom(), $urandom()};

      // Neighbouring units
      set_ready             = chance(ready_percent);
      map_ready             = {chance(ready_percent), chance(ready_percent)};
      window_free           = chance(ready_percent);
      window_alloc_buffer   = chance(50);
      window_current_buffer = chance(50);
      update_level          = chance(ready_percent) ? '0 : UpdateCountBits'($urandom_range(2));
      record_level          = chance(ready_percent) ? '0 : RecordCountBits'($urandom_range(2));
      for (int unsigned word = 0; word < ClassWordBits / 32; word++) begin
        class_data[word*32+:32] = $urandom();
      end
      track_request = chance(20);
    end

    $write("ryg_delta_beats_formal_tb: %0d cycles, %0d tracked entries, %0d good reads, ", Cycles,
           tracked_entries, good_reads);
    $display("%0d failed reads, %0d cycles with two reads, %0d flushes with entries, %0d resets",
             failed_reads, overlap_cycles, flushes, resets);
    if ((tracked_entries < 10000) || (good_reads < 2000) || (failed_reads < 100) ||
        (overlap_cycles < 1000) || (flushes < 20)) begin
      $fatal(1, "ryg_delta_beats_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      tracked_entries <= tracked_entries + int'(tracked_done);
      good_reads      <= good_reads + int'(read_good);
      failed_reads    <= failed_reads + int'(read_failed);
      overlap_cycles  <= overlap_cycles + int'(two_in_flight);
      flushes         <= flushes + int'(flushed_entries);
    end
  end

endmodule
