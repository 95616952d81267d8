// =============================================================================
// tb_delta_credit.sv
// Read credit and beat FIFO room of the delta engine
// =============================================================================

module tb_delta_credit;

  import ryg_pkg::*;

  localparam int CycleLimit = 2000;
  localparam int WatchdogCycles = 32;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                              phy_data_valid = 1'b0;
  logic                              phy_data_ready;
  logic         [      BeatBits-1:0] phy_data = '0;
  logic                              phy_data_last = 1'b0;
  logic                              seq_dlt_dout_start = 1'b0;
  read_ctx_t                         seq_dlt_ctx = '0;
  logic                              dlt_seq_credit;
  logic                              dlt_seq_burst_busy;
  logic                              dlt_seq_beat;
  logic                              sweep_unit_stop = 1'b0;
  logic                              dlt_sweep_read_done;
  logic         [ CellCountBits-1:0] dlt_sweep_conducting;
  logic                              dlt_sweep_length_error;
  logic                              dlt_sweep_idle;
  logic                              dlt_hist_update_valid;
  hist_update_t                      dlt_hist_update;
  logic                              dlt_wr_record_valid;
  read_record_t                      dlt_wr_record;
  logic                              dlt_wr_window_valid;
  logic                              dlt_wr_window_buffer;
  logic         [   AxiAddrBits-1:0] dlt_wr_window_addr;
  logic         [WindowWordBits-1:0] dlt_wr_window_read_data;
  logic                              dlt_fetch_class_read_valid;
  logic                              dlt_fetch_class_read_buffer;
  logic         [ PairIndexBits-1:0] dlt_fetch_class_read_addr;
  logic                              dlt_fetch_map_release;
  logic                              dlt_fetch_map_release_buffer;
  logic                              dlt_regs_busy;
  logic                              dlt_regs_read_done;
  logic                              dlt_regs_stray_beat;
  logic                              dlt_regs_stall;

  ryg_delta_engine u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .phy_data_valid              (phy_data_valid),
      .phy_data_ready              (phy_data_ready),
      .phy_data                    (phy_data),
      .phy_data_last               (phy_data_last),
      .seq_dlt_dout_start          (seq_dlt_dout_start),
      .seq_dlt_ctx                 (seq_dlt_ctx),
      .dlt_seq_credit              (dlt_seq_credit),
      .dlt_seq_burst_busy          (dlt_seq_burst_busy),
      .dlt_seq_beat                (dlt_seq_beat),
      .sweep_unit_stop             (sweep_unit_stop),
      .dlt_sweep_read_done         (dlt_sweep_read_done),
      .dlt_sweep_conducting        (dlt_sweep_conducting),
      .dlt_sweep_length_error      (dlt_sweep_length_error),
      .dlt_sweep_idle              (dlt_sweep_idle),
      .dlt_hist_update_valid       (dlt_hist_update_valid),
      .hist_dlt_update_ready       (1'b1),
      .dlt_hist_update             (dlt_hist_update),
      .hist_dlt_set_ready          (1'b1),
      .dlt_wr_record_valid         (dlt_wr_record_valid),
      .wr_dlt_record_ready         (1'b1),
      .dlt_wr_record               (dlt_wr_record),
      .dlt_wr_window_valid         (dlt_wr_window_valid),
      .wr_dlt_window_ready         (1'b1),
      .dlt_wr_window_buffer        (dlt_wr_window_buffer),
      .dlt_wr_window_addr          (dlt_wr_window_addr),
      .wr_dlt_window_done          (1'b0),
      .wr_dlt_window_read_valid    (1'b0),
      .wr_dlt_window_read_buffer   (1'b0),
      .wr_dlt_window_read_addr     ('0),
      .dlt_wr_window_read_data     (dlt_wr_window_read_data),
      .fetch_dlt_map_ready         (2'b11),
      .dlt_fetch_class_read_valid  (dlt_fetch_class_read_valid),
      .dlt_fetch_class_read_buffer (dlt_fetch_class_read_buffer),
      .dlt_fetch_class_read_addr   (dlt_fetch_class_read_addr),
      .fetch_dlt_class_read_data   ('0),
      .dlt_fetch_map_release       (dlt_fetch_map_release),
      .dlt_fetch_map_release_buffer(dlt_fetch_map_release_buffer),
      .dlt_regs_busy               (dlt_regs_busy),
      .dlt_regs_read_done          (dlt_regs_read_done),
      .dlt_regs_stray_beat         (dlt_regs_stray_beat),
      .dlt_regs_stall              (dlt_regs_stall)
  );

  // ===========================================================================
  // Read schedule
  // ===========================================================================
  // Each read lists the cycles after its DOUT in which the PHY sends a beat,
  // and the first cycle after its DOUT in which the next DOUT may go. A read
  // that lists no cycles sends its page_beats at full rate with the last flag
  // on the last one. A read that lists fewer beats is a burst the PHY ended
  // short, with a last flag on its last beat when early_last is set. The next
  // DOUT then goes as soon as the engine grants credit, which would cut the
  // burst if it has no last flag.
  typedef struct {
    int beats;
    bit classify;
    int sent[$];
    bit early_last;
    int next_dout;
  } read_plan_t;

  read_plan_t plan[$];

  function automatic read_plan_t make_read(int beats, bit classify, int sent[$], int next_dout,
                                           bit early_last = 1'b0);
    read_plan_t read;
    read.beats      = beats;
    read.classify   = classify;
    read.sent       = sent;
    read.early_last = early_last;
    read.next_dout  = next_dout;
    return read;
  endfunction

  function automatic read_ctx_t make_ctx(read_plan_t read);
    read_ctx_t ctx;
    ctx            = '0;
    ctx.page_beats = BeatIndexBits'(read.beats);
    ctx.classify   = read.classify;
    return ctx;
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================
  int cycle = 0;
  int beats_sent = 0;
  int beats_taken = 0;
  int beat_level_max = 0;
  int length_errors = 0;
  int reads_done = 0;
  int stops = 0;
  int dout_cycles[$];
  int done_cycles[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      beats_taken <= beats_taken + int'(dlt_seq_beat);
      length_errors <= length_errors + int'(dlt_sweep_length_error);
      reads_done <= reads_done + int'(dlt_sweep_read_done);
      if (seq_dlt_dout_start) dout_cycles.push_back(cycle);
      if (dlt_sweep_read_done) done_cycles.push_back(cycle);
      beat_level_max <= (int'(u_dut.beat_count) > beat_level_max) ? int'(u_dut.beat_count) :
          beat_level_max;
      if (dlt_regs_stall || !phy_data_ready) $fatal(1, "PHY stalled in cycle %0d", cycle);
      if (dlt_regs_stray_beat) $fatal(1, "beat counted stray in cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // Driver
  // ===========================================================================
  // The sequencer's watchdog ends the job when a short burst keeps the credit
  // low, and the plan goes on with its next read after the stop.
  task automatic run_plan(string name);
    int dout_cycle;
    int read;
    int hold;
    int complete;

    beats_sent     = 0;
    beats_taken    = 0;
    beat_level_max = 0;
    length_errors  = 0;
    reads_done     = 0;
    stops          = 0;
    complete       = 0;
    dout_cycles.delete();
    done_cycles.delete();
    foreach (plan[r]) complete += int'(plan[r].sent.size() == 0);

    read = 0;
    hold = 0;
    seq_dlt_ctx = make_ctx(plan[0]);
    repeat (3) @(negedge clk);
    while (!dlt_seq_credit) @(negedge clk);
    seq_dlt_dout_start = 1'b1;
    dout_cycle = cycle;
    @(negedge clk);

    while (read < plan.size()) begin
      int offset;
      int last_sent;
      bit full;
      bit last_read;
      last_read = (read == plan.size() - 1);
      full      = (plan[read].sent.size() == 0);
      offset    = cycle - dout_cycle;
      last_sent = full ? plan[read].beats : plan[read].sent[plan[read].sent.size()-1];
      if (!last_read) seq_dlt_ctx = make_ctx(plan[read+1]);

      // Beats of the read in progress
      phy_data_last = 1'b0;
      phy_data      = {$urandom, $urandom};
      if (full) begin
        phy_data_valid = (offset >= 1) && (offset <= plan[read].beats);
        phy_data_last  = (offset == plan[read].beats);
      end else begin
        phy_data_valid = (offset inside {plan[read].sent});
        phy_data_last  = plan[read].early_last && (offset == last_sent);
      end
      beats_sent += int'(phy_data_valid);

      // Next DOUT, in the cycle of the last beat at the earliest
      seq_dlt_dout_start = 1'b0;
      sweep_unit_stop    = 1'b0;
      if (last_read) begin
        if (offset > last_sent + 16) break;
      end else if (offset >= plan[read].next_dout && offset >= last_sent) begin
        if (dlt_seq_credit) begin
          seq_dlt_dout_start = 1'b1;
          dout_cycle         = cycle;
          read++;
          hold = 0;
        end else if (hold == WatchdogCycles) begin
          sweep_unit_stop = 1'b1;
          stops++;
          hold = 0;
        end else begin
          hold++;
        end
      end

      if (cycle > CycleLimit) $fatal(1, "%s: no progress after %0d cycles", name, cycle);
      @(negedge clk);
    end
    seq_dlt_dout_start = 1'b0;
    sweep_unit_stop    = 1'b0;
    phy_data_valid     = 1'b0;
    repeat (20) @(negedge clk);

    if (beats_taken != beats_sent) begin
      $fatal(1, "%s: %0d beats taken of %0d sent", name, beats_taken, beats_sent);
    end
    if (reads_done != complete) begin
      $fatal(1, "%s: %0d reads done, %0d expected", name, reads_done, complete);
    end
    $display("%-16s beats %4d  stops %0d  length errors %0d  largest beat FIFO level %0d of %0d",
             name, beats_sent, stops, length_errors, beat_level_max, ryg_delta_pkg::BeatFifoDepth);
  endtask

  // Reads of 16 beats or more may start while the previous read is still in
  // the pipeline, shorter ones only once it has completed
  task automatic check_overlap(string name, bit overlap);
    for (int r = 0; r + 1 < dout_cycles.size(); r++) begin
      if (overlap && dout_cycles[r+1] >= done_cycles[r]) begin
        $fatal(1, "%s: DOUT %0d in cycle %0d waited for read %0d done in cycle %0d", name, r + 1,
               dout_cycles[r+1], r, done_cycles[r]);
      end
      if (!overlap && dout_cycles[r+1] <= done_cycles[r]) begin
        $fatal(1, "%s: DOUT %0d in cycle %0d before read %0d done in cycle %0d", name, r + 1,
               dout_cycles[r+1], r, done_cycles[r]);
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int full_rate[$];
    void'($urandom(7));
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // Five short bursts in a row with class maps. Cut one after another, each
    // read would still wait behind the words left by the one before.
    plan.push_back(make_read(34, 1'b1, '{1, 2, 3, 5, 6, 7, 8, 9, 11, 12, 13, 14, 15, 16}, 17));
    plan.push_back(make_read(36, 1'b1, '{1, 2, 3, 4, 6, 7, 8, 10, 11, 13, 14, 15, 16, 17, 18}, 18));
    plan.push_back(make_read(
                   21, 1'b1, '{1, 2, 5, 6, 8, 9, 10, 11, 12, 13, 14, 16, 17, 18, 19, 20, 21, 22}, 22
                   ));
    plan.push_back(make_read(39, 1'b1, '{1, 2, 3, 4, 5, 6, 7}, 10));
    plan.push_back(make_read(38, 1'b1, '{1, 2, 4}, 5));
    plan.push_back(make_read(21, 1'b1, full_rate, 0));
    run_plan("cut chain");

    // Two bursts closed by an early last flag after two beats, then a full one.
    // Started right behind them, the full read would wait on the write-back
    // of pair 0 behind the words left by the second.
    plan.delete();
    plan.push_back(make_read(33, 1'b1, '{2, 3}, 5, 1'b1));
    plan.push_back(make_read(33, 1'b1, '{1, 2}, 4, 1'b1));
    plan.push_back(make_read(33, 1'b1, full_rate, 0));
    run_plan("early ends");

    // Back-to-back long pages overlap, short pages do not
    plan.delete();
    for (int r = 0; r < 4; r++) plan.push_back(make_read(24, r[0], full_rate, 0));
    run_plan("long pages");
    check_overlap("long pages", 1'b1);
    plan.delete();
    for (int r = 0; r < 4; r++) plan.push_back(make_read(15, r[0], full_rate, 0));
    run_plan("short pages");
    check_overlap("short pages", 1'b0);

    $display("PASS delta_credit");
    $finish;
  end

endmodule
