// =============================================================================
// ryg_abort_progress_formal_tb.sv
// Random stimulus for the abort to idle proof wrapper
// =============================================================================

module ryg_abort_progress_formal_tb
  import ryg_pkg::*;
#(
    parameter int unsigned Cycles = 200000,
    parameter int unsigned Seed   = 1
);

  logic                             clk;
  logic                             rst_n;
  logic                             abort_request;
  logic                             job_valid;
  desc_t                            job_desc;
  logic         [              3:0] desc_count;
  logic                             seq_ready;
  logic                             seq_idle;
  logic                             seq_timeout;
  logic                             seq_restore_timeout;
  level_entry_t                     level_entry;
  logic                             read_done_request;
  logic         [CellCountBits-1:0] conducting;
  logic                             length_error;
  logic                             delta_idle_request;
  logic                             hist_update_idle_request;
  logic                             set_ready;
  logic                             set_index;
  logic                             set_owned;
  logic                             saturated;
  logic                             fetch_ready;
  logic                             fetch_error;
  logic                             llr_done;
  logic                             page_ready_request;
  logic                             job_ready_request;
  logic                             abort_seen;
  logic                             sweep_busy;
  logic                             engine_idle_seen;

  ryg_abort_progress_formal u_formal (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .abort_request           (abort_request),
      .job_valid               (job_valid),
      .job_desc                (job_desc),
      .desc_count              (desc_count),
      .seq_ready               (seq_ready),
      .seq_idle                (seq_idle),
      .seq_timeout             (seq_timeout),
      .seq_restore_timeout     (seq_restore_timeout),
      .level_entry             (level_entry),
      .read_done_request       (read_done_request),
      .conducting              (conducting),
      .length_error            (length_error),
      .delta_idle_request      (delta_idle_request),
      .hist_update_idle_request(hist_update_idle_request),
      .set_ready               (set_ready),
      .set_index               (set_index),
      .set_owned               (set_owned),
      .saturated               (saturated),
      .fetch_ready             (fetch_ready),
      .fetch_error             (fetch_error),
      .llr_done                (llr_done),
      .page_ready_request      (page_ready_request),
      .job_ready_request       (job_ready_request),
      .abort_seen              (abort_seen),
      .sweep_busy              (sweep_busy),
      .engine_idle_seen        (engine_idle_seen)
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
  // Descriptors are mostly legal and short, so that aborts meet every phase of
  // a job. Rates change every 512 cycles. Inputs change on the falling edge.
  int unsigned neighbour_percent;
  int unsigned abort_per_mille;
  int unsigned busy_aborts = 0;
  int unsigned idle_after_abort = 0;
  int unsigned busy_cycles = 0;
  int unsigned resets = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic desc_t draw_desc();
    desc_t desc;
    for (int unsigned word = 0; word < ($bits(desc_t) + 31) / 32; word++) begin
      desc[word*32+:32] = $urandom();
    end
    if (chance(90)) begin
      desc.mode                 = cell_mode_e'($urandom_range(3));
      desc.level_index          = '0;
      desc.order                = order_e'($urandom_range(2));
      desc.page_count           = PageCountBits'($urandom_range(1, 3));
      desc.page_beats           = BeatIndexBits'($urandom_range(1, 64));
      desc.level_count          = LevelCountBits'($urandom_range(1, 4));
      desc.repeat_count         = RepeatBits'($urandom_range(1, 2));
      desc.step                 = LevelBits'(1);
      desc.start_offset         = '0;
      desc.capture              = '0;
      desc.capture.read_records = chance(50);
      desc.capture.hist_dump    = (desc.order != OrderBisecting) && chance(50);
      desc.result_base[2:0]     = '0;
    end
    return desc;
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n                    = 1'b0;
    abort_request            = 1'b0;
    job_valid                = 1'b0;
    job_desc                 = '0;
    desc_count               = '0;
    seq_ready                = 1'b0;
    seq_idle                 = 1'b1;
    seq_timeout              = 1'b0;
    seq_restore_timeout      = 1'b0;
    level_entry              = '0;
    read_done_request        = 1'b0;
    conducting               = '0;
    length_error             = 1'b0;
    delta_idle_request       = 1'b1;
    hist_update_idle_request = 1'b1;
    set_ready                = 1'b0;
    set_index                = 1'b0;
    set_owned                = 1'b0;
    saturated                = 1'b0;
    fetch_ready              = 1'b0;
    fetch_error              = 1'b0;
    llr_done                 = 1'b0;
    page_ready_request       = 1'b0;
    job_ready_request        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 512) == 0) begin
        neighbour_percent = 20 + $urandom_range(80);
        abort_per_mille   = $urandom_range(1, 20);
      end
      @(negedge clk);
      rst_n = ($urandom_range(19999) != 0);
      resets += int'(!rst_n);
      abort_request            = ($urandom_range(999) < abort_per_mille);
      job_valid                = chance(20);
      job_desc                 = draw_desc();
      desc_count               = 4'($urandom_range(8));
      seq_ready                = chance(neighbour_percent);
      seq_idle                 = chance(neighbour_percent);
      seq_timeout              = ($urandom_range(1999) == 0);
      seq_restore_timeout      = ($urandom_range(4999) == 0);
      level_entry              = level_entry_t'($urandom());
      level_entry.min_offset   = -8'sd128;
      level_entry.max_offset   = 8'sd127;
      read_done_request        = chance(10);
      conducting               = CellCountBits'($urandom());
      length_error             = ($urandom_range(1999) == 0);
      delta_idle_request       = chance(neighbour_percent);
      hist_update_idle_request = chance(neighbour_percent);
      set_ready                = chance(neighbour_percent);
      set_index                = chance(50);
      set_owned                = chance(neighbour_percent);
      saturated                = chance(5);
      fetch_ready              = chance(neighbour_percent);
      fetch_error              = ($urandom_range(1999) == 0);
      llr_done                 = chance(5);
      page_ready_request       = chance(neighbour_percent);
      job_ready_request        = chance(neighbour_percent);
    end

    $display(
        "ryg_abort_progress_formal_tb: %0d cycles, %0d aborts of a busy sweep, %0d idle, %0d busy, %0d resets",
        Cycles, busy_aborts, idle_after_abort, busy_cycles, resets);
    if ((busy_aborts < 500) || (busy_cycles < 50000)) begin
      $fatal(1, "ryg_abort_progress_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      busy_aborts      <= busy_aborts + int'(abort_seen);
      idle_after_abort <= idle_after_abort + int'(engine_idle_seen);
      busy_cycles      <= busy_cycles + int'(sweep_busy);
    end
  end

endmodule
