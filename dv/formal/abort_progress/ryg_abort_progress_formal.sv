// =============================================================================
// ryg_abort_progress_formal.sv
// Abort to idle proof wrapper of the sweep controller
// =============================================================================

module ryg_abort_progress_formal
  import ryg_pkg::*;
#(
    // Cycles after the abort from which the delta engine and histogram update path are quiet
    parameter int unsigned DeltaStopMax = 8,
    // Cycles after the abort from which the writer takes page records and job ends at once
    parameter int unsigned WriterStopMax = 2,
    // Claimed bound, in cycles after the abort reaches the sweep controller
    parameter int unsigned SweepIdleMax = 16,
    localparam int unsigned TimerBits = 6
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic                             abort_request,
    input logic                             job_valid,
    input desc_t                            job_desc,
    input logic         [              3:0] desc_count,
    input logic                             seq_ready,
    input logic                             seq_idle,
    input logic                             seq_timeout,
    input logic                             seq_restore_timeout,
    input level_entry_t                     level_entry,
    input logic                             read_done_request,
    input logic         [CellCountBits-1:0] conducting,
    input logic                             length_error,
    input logic                             delta_idle_request,
    input logic                             hist_update_idle_request,
    input logic                             set_ready,
    input logic                             set_index,
    input logic                             set_owned,
    input logic                             saturated,
    input logic                             fetch_ready,
    input logic                             fetch_error,
    input logic                             llr_done,
    input logic                             page_ready_request,
    input logic                             job_ready_request,

    // Observed for the testbench
    output logic abort_seen,
    output logic sweep_busy,
    output logic engine_idle_seen
);

  // ---------------------------------------------------------------------------
  // Abort timer
  // ---------------------------------------------------------------------------
  // Counts the cycles since the last abort, saturating, from one in the cycle
  // after it. A job taken later ends the count.
  logic                 regs_engine_abort;
  logic                 sweep_queue_job_ready;
  logic                 job_take;
  logic                 sweep_unit_stop;
  logic                 timing_q;
  logic [TimerBits-1:0] since_q;
  logic                 delta_quiet;
  logic                 writer_quiet;

  assign regs_engine_abort = abort_request;
  assign job_take = job_valid && sweep_queue_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= 1'b0;
      since_q  <= '0;
    end else if (regs_engine_abort) begin
      timing_q <= 1'b1;
      since_q  <= TimerBits'(1);
    end else if (job_take) begin
      timing_q <= 1'b0;
    end else if (timing_q && (since_q != '1)) begin
      since_q <= since_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Delta engine and writer
  // ---------------------------------------------------------------------------
  // Both are free until an abort. From DeltaStopMax cycles after it until the
  // next job the delta engine is idle and completes no read and the histogram
  // update path is idle. From WriterStopMax cycles the writer takes page
  // records and job ends at once, as it drops records while stopped and waits
  // in its idle state for the job end.
  assign delta_quiet  = timing_q && (since_q >= TimerBits'(DeltaStopMax));
  assign writer_quiet = timing_q && (since_q >= TimerBits'(WriterStopMax));

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  logic                              sweep_queue_halt;
  logic                              sweep_seq_stop;
  logic                              sweep_seq_req_valid;
  seq_req_t                          sweep_seq_req;
  logic         [LevelEntryBits-1:0] sweep_seq_level_select;
  logic                              sweep_hist_acquire;
  logic                              sweep_hist_hold;
  logic                              hist_sweep_set_ready;
  logic                              hist_sweep_set_index;
  logic                              hist_sweep_set_owned;
  logic                              sweep_hist_drain;
  logic                              hist_sweep_update_idle;
  logic                              hist_sweep_saturated;
  logic                              sweep_fetch_req_valid;
  fetch_req_t                        sweep_fetch_req;
  logic                              sweep_llr_start;
  llr_req_t                          sweep_llr_req;
  logic                              sweep_wr_page_valid;
  page_record_t                      sweep_wr_page;
  logic                              sweep_wr_job_valid;
  job_end_t                          sweep_wr_job;
  logic                              sweep_regs_busy;
  logic                              sweep_regs_page_done;

  logic                              dlt_sweep_read_done;
  logic                              dlt_sweep_idle;
  logic                              wr_sweep_page_ready;
  logic                              wr_sweep_job_ready;

  assign dlt_sweep_read_done    = read_done_request && !delta_quiet;
  assign dlt_sweep_idle         = delta_idle_request || delta_quiet;
  assign hist_sweep_update_idle = hist_update_idle_request || delta_quiet;
  assign wr_sweep_page_ready    = page_ready_request || writer_quiet;
  assign wr_sweep_job_ready     = job_ready_request || writer_quiet;

  assign hist_sweep_set_ready   = set_ready;
  assign hist_sweep_set_index   = set_index;
  assign hist_sweep_set_owned   = set_owned;
  assign hist_sweep_saturated   = saturated;

  ryg_sweep_ctrl u_sweep (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_engine_abort        (regs_engine_abort),
      .queue_sweep_job_valid    (job_valid),
      .queue_sweep_job          (job_desc),
      .sweep_queue_job_ready    (sweep_queue_job_ready),
      .sweep_queue_halt         (sweep_queue_halt),
      .queue_sweep_job_live     (desc_count != '0),
      .sweep_seq_req_valid      (sweep_seq_req_valid),
      .sweep_seq_req            (sweep_seq_req),
      .seq_sweep_req_ready      (seq_ready),
      .seq_sweep_idle           (seq_idle),
      .seq_sweep_timeout        (seq_timeout),
      .seq_sweep_restore_timeout(seq_restore_timeout),
      .sweep_seq_level_select   (sweep_seq_level_select),
      .seq_sweep_level_entry    (level_entry),
      .sweep_unit_stop          (sweep_unit_stop),
      .sweep_seq_stop           (sweep_seq_stop),
      .dlt_sweep_read_done      (dlt_sweep_read_done),
      .dlt_sweep_conducting     (conducting),
      .dlt_sweep_length_error   (length_error),
      .dlt_sweep_idle           (dlt_sweep_idle),
      .sweep_hist_acquire       (sweep_hist_acquire),
      .sweep_hist_hold          (sweep_hist_hold),
      .hist_sweep_set_ready     (hist_sweep_set_ready),
      .hist_sweep_set_index     (hist_sweep_set_index),
      .hist_sweep_set_owned     (hist_sweep_set_owned),
      .sweep_hist_drain         (sweep_hist_drain),
      .hist_sweep_update_idle   (hist_sweep_update_idle),
      .hist_sweep_saturated     (hist_sweep_saturated),
      .sweep_fetch_req_valid    (sweep_fetch_req_valid),
      .fetch_sweep_req_ready    (fetch_ready),
      .sweep_fetch_req          (sweep_fetch_req),
      .fetch_sweep_error        (fetch_error),
      .sweep_llr_start          (sweep_llr_start),
      .sweep_llr_req            (sweep_llr_req),
      .llr_sweep_done           (llr_done),
      .sweep_wr_page_valid      (sweep_wr_page_valid),
      .wr_sweep_page_ready      (wr_sweep_page_ready),
      .sweep_wr_page            (sweep_wr_page),
      .sweep_wr_job_valid       (sweep_wr_job_valid),
      .wr_sweep_job_ready       (wr_sweep_job_ready),
      .sweep_wr_job             (sweep_wr_job),
      .sweep_regs_busy          (sweep_regs_busy),
      .sweep_regs_page_done     (sweep_regs_page_done)
  );

  // ---------------------------------------------------------------------------
  // Reach, for the testbench
  // ---------------------------------------------------------------------------
  assign abort_seen       = regs_engine_abort && sweep_regs_busy;
  assign sweep_busy       = sweep_regs_busy;
  assign engine_idle_seen = timing_q && !sweep_regs_busy;

  // ---------------------------------------------------------------------------
  // Controller state used by the inductive lemmas
  // ---------------------------------------------------------------------------
  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateDrain = 4'd5;
  localparam logic [3:0] StateStop = 4'd8;
  localparam logic [3:0] StateJobEnd = 4'd10;

  logic    [3:0] sweep_state;
  logic          sweep_stopped;
  status_e       sweep_status;

  assign sweep_state   = u_sweep.state_q;
  assign sweep_stopped = u_sweep.stopped_q;
  assign sweep_status  = u_sweep.status_q;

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
      p_sweep_idle :
      assert (!(timing_q && (since_q >= TimerBits'(SweepIdleMax))) || !sweep_regs_busy);

      // Inductive lemmas, controller state
      l_state_range : assert (sweep_state <= StateJobEnd);
      l_stopped_state :
      assert (!sweep_stopped || (sweep_state == StateIdle) || (sweep_state == StateDrain) ||
          (sweep_state >= StateStop));
      l_busy : assert (sweep_regs_busy == (sweep_state != StateIdle));
      l_job_end : assert (sweep_wr_job_valid == (sweep_state == StateJobEnd));
      l_stopped_status :
      assert (!(sweep_stopped && (sweep_state != StateIdle)) || (sweep_status != StatusOk));
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{
    sweep_queue_halt,
    sweep_seq_stop,
    sweep_seq_req_valid,
    sweep_seq_req,
    sweep_seq_level_select,
    sweep_fetch_req_valid,
    sweep_fetch_req,
    sweep_llr_start,
    sweep_llr_req,
    sweep_wr_page,
    sweep_wr_job,
    sweep_regs_page_done,
    sweep_hist_acquire,
    sweep_hist_hold,
    sweep_hist_drain
  };

endmodule
