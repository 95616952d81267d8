// =============================================================================
// ryg_writer_axi_formal_tb.sv
// Random stimulus for the result writer proof wrapper
// =============================================================================

module ryg_writer_axi_formal_tb
  import ryg_pkg::*;
#(
    parameter int unsigned Cycles = 200000,
    parameter int unsigned Seed   = 1
);

  localparam int unsigned Segments = 2;

  logic                                          clk;
  logic                                          rst_n;
  logic                                          job_start;
  logic                                          abort_request;
  logic        [Segments-1:0]                    segment_request;
  logic        [Segments-1:0][  AxiAddrBits-1:0] segment_addr;
  logic        [Segments-1:0][BeatIndexBits-1:0] segment_beats;
  logic        [Segments-1:0]                    source_beat_request;
  logic                                          job_end_request;
  job_end_t                                      job_end_free;
  llr_result_t                                   llr_free;
  logic                                          hist_ready;
  logic                                          hist_data_request;
  bin_pair_t                                     hist_data;
  logic                                          awready;
  logic                                          wready;
  logic                                          b_request;
  logic        [         1:0]                    bresp;
  logic                                          track_request;
  logic                                          job_active;
  logic                                          aw_seen;
  logic                                          w_last_seen;
  logic                                          cmpl_seen;
  logic                                          aborted_cmpl_seen;
  logic                                          tracked_done;
  logic                                          buffer_full;
  logic                                          w_early_seen;

  ryg_writer_axi_formal u_formal (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_start          (job_start),
      .abort_request      (abort_request),
      .segment_request    (segment_request),
      .segment_addr       (segment_addr),
      .segment_beats      (segment_beats),
      .source_beat_request(source_beat_request),
      .job_end_request    (job_end_request),
      .job_end_free       (job_end_free),
      .llr_free           (llr_free),
      .hist_ready         (hist_ready),
      .hist_data_request  (hist_data_request),
      .hist_data          (hist_data),
      .awready            (awready),
      .wready             (wready),
      .b_request          (b_request),
      .bresp              (bresp),
      .track_request      (track_request),
      .job_active         (job_active),
      .aw_seen            (aw_seen),
      .w_last_seen        (w_last_seen),
      .cmpl_seen          (cmpl_seen),
      .aborted_cmpl_seen  (aborted_cmpl_seen),
      .tracked_done       (tracked_done),
      .buffer_full        (buffer_full),
      .w_early_seen       (w_early_seen)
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
  // Rates change every 512 cycles, so that the buffer fills and drains and
  // aborts meet every phase of a job. A slow AW channel in half the phases
  // lets W run ahead of AWREADY. Inputs change on the falling edge.
  int unsigned slave_percent;
  int unsigned aw_percent;
  int unsigned segment_percent;
  int unsigned end_percent;
  int unsigned abort_per_mille;
  int unsigned bursts = 0;
  int unsigned tracked_bursts = 0;
  int unsigned completions = 0;
  int unsigned aborted = 0;
  int unsigned full_cycles = 0;
  int unsigned early_beats = 0;
  int unsigned resets = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Segments are mostly short, and placed near a 4 KB boundary half the time
  function automatic logic [AxiAddrBits-1:0] draw_addr();
    logic [AxiAddrBits-1:0] addr;
    addr = {16'($urandom()), 32'($urandom())};
    if (chance(50)) begin
      addr[11:0] = 12'(13'h1000 - 13'($urandom_range(32) * 8));
    end
    return addr;
  endfunction

  function automatic logic [BeatIndexBits-1:0] draw_beats();
    if (chance(80)) begin
      return BeatIndexBits'($urandom_range(40));
    end
    return BeatIndexBits'($urandom_range(300));
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n               = 1'b0;
    job_start           = 1'b0;
    abort_request       = 1'b0;
    segment_request     = '0;
    segment_addr        = '0;
    segment_beats       = '0;
    source_beat_request = '0;
    job_end_request     = 1'b0;
    job_end_free        = '0;
    llr_free            = '0;
    hist_ready          = 1'b0;
    hist_data_request   = 1'b0;
    hist_data           = '0;
    awready             = 1'b0;
    wready              = 1'b0;
    b_request           = 1'b0;
    bresp               = '0;
    track_request       = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 512) == 0) begin
        slave_percent   = 10 + $urandom_range(90);
        aw_percent      = chance(50) ? slave_percent : 5 + $urandom_range(30);
        segment_percent = $urandom_range(30);
        end_percent     = $urandom_range(5);
        abort_per_mille = $urandom_range(8);
      end
      @(negedge clk);
      rst_n = ($urandom_range(19999) != 0);
      resets += int'(!rst_n);
      job_start     = chance(30);
      abort_request = ($urandom_range(999) < abort_per_mille);
      for (int unsigned segment = 0; segment < Segments; segment++) begin
        segment_request[segment]     = chance(segment_percent);
        segment_addr[segment]        = draw_addr();
        segment_beats[segment]       = draw_beats();
        source_beat_request[segment] = chance(80);
      end
      job_end_request           = chance(end_percent);
      job_end_free              = '0;
      job_end_free.job_id       = 16'($urandom());
      job_end_free.status       = status_e'($urandom_range(3) == 0 ? $urandom_range(7) : 0);
      job_end_free.result_base  = draw_addr();
      job_end_free.write_record = chance(80);
      job_end_free.hist_dump    = chance(50);
      job_end_free.llr          = chance(50);
      llr_free.valid            = chance(50);
      hist_ready                = chance(70);
      hist_data_request         = chance(60);
      hist_data                 = bin_pair_t'($urandom());
      awready                   = chance(aw_percent);
      wready                    = chance(slave_percent);
      b_request                 = chance(slave_percent);
      bresp                     = ($urandom_range(49) == 0) ? 2'b10 : 2'b00;
      track_request             = chance(30);
    end

    $write("ryg_writer_axi_formal_tb: %0d cycles, %0d bursts, %0d tracked, ", Cycles, bursts,
           tracked_bursts);
    $display("%0d completions, %0d ABORTED, %0d full, %0d W beats before their AW, %0d resets",
             completions, aborted, full_cycles, early_beats, resets);
    if ((bursts < 5000) || (tracked_bursts < 1000) || (completions < 200) || (aborted < 20) ||
        (full_cycles < 1000) || (early_beats < 1000)) begin
      $fatal(1, "ryg_writer_axi_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      bursts         <= bursts + int'(aw_seen);
      tracked_bursts <= tracked_bursts + int'(tracked_done);
      completions    <= completions + int'(cmpl_seen);
      aborted        <= aborted + int'(aborted_cmpl_seen);
      full_cycles    <= full_cycles + int'(buffer_full);
      early_beats    <= early_beats + int'(w_early_seen);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{job_active, w_last_seen};

endmodule
