// =============================================================================
// ryg_job_queue_formal_tb.sv
// Random stimulus for the job queue proof wrapper
// =============================================================================

module ryg_job_queue_formal_tb
  import ryg_pkg::*;
#(
    parameter int unsigned Cycles = 200000,
    parameter int unsigned Seed   = 1
);

  logic           clk;
  logic           rst_n;
  logic    [ 2:0] command;
  desc_t          push_desc;
  logic           sweep_ready;
  logic           sweep_halt;
  logic           post_request;
  status_e        post_status;
  logic    [ 7:0] post_valley;
  logic    [15:0] post_pages;
  logic           track_request;
  logic           queue_full;
  logic           job_active;
  logic    [ 3:0] desc_count;
  logic    [ 4:0] cmpl_count;
  logic           flush_post_seen;
  logic           aborted_post_seen;
  logic           tracked_done;

  ryg_job_queue_formal u_formal (
      .clk              (clk),
      .rst_n            (rst_n),
      .command          (command),
      .push_desc        (push_desc),
      .sweep_ready      (sweep_ready),
      .sweep_halt       (sweep_halt),
      .post_request     (post_request),
      .post_status      (post_status),
      .post_valley      (post_valley),
      .post_pages       (post_pages),
      .track_request    (track_request),
      .queue_full       (queue_full),
      .job_active       (job_active),
      .desc_count       (desc_count),
      .cmpl_count       (cmpl_count),
      .flush_post_seen  (flush_post_seen),
      .aborted_post_seen(aborted_post_seen),
      .tracked_done     (tracked_done)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Command weights change every 512 cycles, so that the queue fills, drains,
  // halts and sees aborts with every occupancy. Inputs change on the falling
  // edge.
  int unsigned push_weight;
  int unsigned pop_weight;
  int unsigned abort_weight;
  int unsigned resume_weight;
  int unsigned ready_percent;
  int unsigned post_percent;
  int unsigned tracked_jobs = 0;
  int unsigned flushed_posts = 0;
  int unsigned aborted_posts = 0;
  int unsigned full_cycles = 0;
  int unsigned resets = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [2:0] draw_command();
    int unsigned total;
    int unsigned pick;
    total = 100 + push_weight + pop_weight + abort_weight + resume_weight;
    pick  = $urandom_range(total - 1);
    if (pick < push_weight) return 3'd1;
    pick -= push_weight;
    if (pick < pop_weight) return 3'd2;
    pick -= pop_weight;
    if (pick < resume_weight) return 3'd3;
    pick -= resume_weight;
    if (pick < abort_weight) return 3'd4;
    return 3'(($urandom_range(3) == 0) ? 5 + $urandom_range(2) : 0);
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n         = 1'b0;
    command       = '0;
    push_desc     = '0;
    sweep_ready   = 1'b0;
    sweep_halt    = 1'b0;
    post_request  = 1'b0;
    post_status   = StatusOk;
    post_valley   = '0;
    post_pages    = '0;
    track_request = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 512) == 0) begin
        push_weight   = $urandom_range(60);
        pop_weight    = $urandom_range(60);
        abort_weight  = $urandom_range(3);
        resume_weight = $urandom_range(10);
        ready_percent = $urandom_range(100);
        post_percent  = $urandom_range(30);
      end
      @(negedge clk);
      rst_n = ($urandom_range(19999) != 0);
      resets += int'(!rst_n);
      command = draw_command();
      for (int unsigned word = 0; word < ($bits(desc_t) + 31) / 32; word++) begin
        push_desc[word*32+:32] = $urandom();
      end
      sweep_ready   = chance(ready_percent);
      sweep_halt    = ($urandom_range(999) == 0);
      post_request  = chance(post_percent);
      post_status   = status_e'($urandom_range(7));
      post_valley   = 8'($urandom());
      post_pages    = 16'($urandom());
      track_request = chance(20);
    end

    $write("ryg_job_queue_formal_tb: %0d cycles, %0d tracked jobs, %0d FLUSHED, ", Cycles,
           tracked_jobs, flushed_posts);
    $display("%0d ABORTED, %0d full, %0d resets", aborted_posts, full_cycles, resets);
    if ((tracked_jobs < 1000) || (flushed_posts < 100) || (aborted_posts < 10) ||
        (full_cycles < 1000)) begin
      $fatal(1, "ryg_job_queue_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      tracked_jobs  <= tracked_jobs + int'(tracked_done);
      flushed_posts <= flushed_posts + int'(flush_post_seen);
      aborted_posts <= aborted_posts + int'(aborted_post_seen);
      full_cycles   <= full_cycles + int'(queue_full);
    end
  end

endmodule
