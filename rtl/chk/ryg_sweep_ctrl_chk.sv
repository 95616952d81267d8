// =============================================================================
// ryg_sweep_ctrl_chk.sv
// Handshake and job-flow checks of the sweep controller
// =============================================================================

module ryg_sweep_ctrl_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              regs_engine_abort,
    input logic                              queue_sweep_job_valid,
    input logic                              sweep_queue_job_ready,
    input logic                              sweep_seq_req_valid,
    input seq_req_t                          sweep_seq_req,
    input logic                              seq_sweep_req_ready,
    input logic         [LevelEntryBits-1:0] sweep_seq_level_select,
    input logic                              sweep_unit_stop,
    input logic                              sweep_seq_stop,
    input logic                              dlt_sweep_idle,
    input logic                              dlt_sweep_read_done,
    input logic                              sweep_hist_acquire,
    input logic                              hist_sweep_set_owned,
    input logic                              sweep_hist_drain,
    input logic                              hist_sweep_update_idle,
    input logic                              sweep_fetch_req_valid,
    input logic                              fetch_sweep_req_ready,
    input fetch_req_t                        sweep_fetch_req,
    input logic                              sweep_llr_start,
    input logic                              sweep_wr_page_valid,
    input logic                              wr_sweep_page_ready,
    input page_record_t                      sweep_wr_page,
    input logic                              sweep_wr_job_valid,
    input logic                              wr_sweep_job_ready,
    input job_end_t                          sweep_wr_job,
    input logic                              sweep_regs_busy,

    // Only the order and page count of the job are checked
    // verilator lint_off UNUSEDSIGNAL
    input desc_t        desc_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic  [31:0] reads_sent,
    input logic  [31:0] reads_done,
    input logic         page_push_valid,
    input logic         page_push_ready
);

  localparam int unsigned AbortLimit = 32;
  localparam int unsigned AgeBits = 6;

  // Abort bounds proved for the controller with its neighbours quiet from
  // a given number of cycles after the abort
  localparam int unsigned QuietEarly = 8;
  localparam int unsigned IdleEarly = 16;
  localparam int unsigned QuietLate = 23;
  localparam int unsigned IdleLate = 31;
  localparam int unsigned WriterQuiet = 2;

  // ---------------------------------------------------------------------------
  // Per-job history
  // ---------------------------------------------------------------------------
  logic                        job_take;
  logic                        req_taken;
  logic                        read_taken;
  logic                        stopped_q;
  logic                        stop_seen_q;
  logic                        acquire_seen_q;
  logic                        drain_seen_q;
  logic                        request_seen_q;
  logic                        fetch_seen_q;
  logic                        read_seen_q;
  logic signed [LevelBits-1:0] previous_level_q;
  logic                        abort_armed_q;
  logic        [  AgeBits-1:0] abort_age_q;

  assign job_take   = queue_sweep_job_valid && sweep_queue_job_ready;
  assign req_taken  = sweep_seq_req_valid && seq_sweep_req_ready;
  assign read_taken = req_taken && (sweep_seq_req.op == SeqOpRead);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q        <= 1'b0;
      stop_seen_q      <= 1'b0;
      acquire_seen_q   <= 1'b0;
      drain_seen_q     <= 1'b0;
      request_seen_q   <= 1'b0;
      fetch_seen_q     <= 1'b0;
      read_seen_q      <= 1'b0;
      previous_level_q <= '0;
    end else if (job_take) begin
      stopped_q        <= 1'b0;
      stop_seen_q      <= 1'b0;
      acquire_seen_q   <= 1'b0;
      drain_seen_q     <= 1'b0;
      request_seen_q   <= 1'b0;
      fetch_seen_q     <= 1'b0;
      read_seen_q      <= 1'b0;
      previous_level_q <= '0;
    end else begin
      stopped_q      <= stopped_q || sweep_unit_stop;
      stop_seen_q    <= stop_seen_q || sweep_unit_stop;
      acquire_seen_q <= acquire_seen_q || sweep_hist_acquire;
      drain_seen_q   <= drain_seen_q || sweep_hist_drain;
      request_seen_q <= request_seen_q || sweep_seq_req_valid;
      fetch_seen_q   <= fetch_seen_q || sweep_fetch_req_valid;
      if (read_taken) begin
        read_seen_q      <= 1'b1;
        previous_level_q <= sweep_seq_req.level;
      end
    end
  end

  // Cycles from an abort of a busy controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_armed_q <= 1'b0;
      abort_age_q   <= '0;
    end else if (!sweep_regs_busy) begin
      abort_armed_q <= 1'b0;
      abort_age_q   <= '0;
    end else if (regs_engine_abort && !abort_armed_q) begin
      abort_armed_q <= 1'b1;
      abort_age_q   <= AgeBits'(1);
    end else if (abort_armed_q) begin
      abort_age_q <= abort_age_q + 1'b1;
    end
  end

  // First cycles from which the delta engine with the histogram update path,
  // and the writer, have stayed quiet since the abort
  logic               delta_quiet;
  logic               writer_quiet;
  logic [AgeBits-1:0] delta_quiet_from_q;
  logic [AgeBits-1:0] writer_quiet_from_q;

  assign delta_quiet = dlt_sweep_idle && hist_sweep_update_idle && !dlt_sweep_read_done;
  assign writer_quiet = (wr_sweep_page_ready || !sweep_wr_page_valid)
                      && (wr_sweep_job_ready || !sweep_wr_job_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_quiet_from_q  <= '0;
      writer_quiet_from_q <= '0;
    end else if (!abort_armed_q) begin
      delta_quiet_from_q  <= AgeBits'(1);
      writer_quiet_from_q <= AgeBits'(1);
    end else if (abort_age_q != '1) begin
      if (!delta_quiet) begin
        delta_quiet_from_q <= abort_age_q + 1'b1;
      end
      if (!writer_quiet) begin
        writer_quiet_from_q <= abort_age_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  // A stop withdraws the sequencer request and the fetch request
  a_seq_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_seq_req_valid && !seq_sweep_req_ready) |=>
      sweep_unit_stop || (sweep_seq_req_valid && $stable(
      sweep_seq_req
  )));

  a_fetch_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_fetch_req_valid && !fetch_sweep_req_ready) |=>
      sweep_unit_stop || (sweep_fetch_req_valid && $stable(
      sweep_fetch_req
  )));

  a_page_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_wr_page_valid && !wr_sweep_page_ready) |=>
      sweep_wr_page_valid && $stable(
      sweep_wr_page
  ));

  a_job_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_wr_job_valid && !wr_sweep_job_ready) |=>
      sweep_wr_job_valid && $stable(
      sweep_wr_job
  ));

  // ---------------------------------------------------------------------------
  // Page record queue
  // ---------------------------------------------------------------------------
  a_page_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) page_push_valid |-> page_push_ready);

  // ---------------------------------------------------------------------------
  // Job ownership
  // ---------------------------------------------------------------------------
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_queue_job_ready |-> !sweep_regs_busy);

  a_busy_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |=> sweep_regs_busy);

  a_busy_ends_with_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_wr_job_valid && wr_sweep_job_ready) |=> !sweep_regs_busy && !sweep_wr_job_valid);

  a_outputs_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_seq_req_valid || sweep_fetch_req_valid || sweep_wr_page_valid ||
     sweep_wr_job_valid || sweep_hist_acquire || sweep_llr_start) |-> sweep_regs_busy);

  a_level_select_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_seq_level_select < LevelEntryBits'(LevelEntries));

  // ---------------------------------------------------------------------------
  // Stop, set and LLR pulses
  // ---------------------------------------------------------------------------
  a_stop_once :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_unit_stop |-> !stop_seen_q);

  // A flush request serves every stop and abort up to its flush cycle, so the
  // next request comes three cycles later at the earliest
  a_flush_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_seq_stop |=> !sweep_seq_stop [* 2]);

  a_quiet_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_unit_stop || stopped_q) |-> !sweep_seq_req_valid && !sweep_fetch_req_valid &&
                                       !sweep_hist_acquire && !sweep_llr_start);

  a_acquire_once :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_hist_acquire |-> !acquire_seen_q);

  a_acquire_histogram_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_hist_acquire |-> (desc_q.order == OrderAscending) ||
                           (desc_q.order == OrderDescending));

  a_drain_once :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_hist_drain |-> !drain_seen_q);

  a_drain_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_hist_drain |-> hist_sweep_set_owned && hist_sweep_update_idle && dlt_sweep_idle);

  a_llr_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_llr_start |-> hist_sweep_set_owned && drain_seen_q);

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  a_reads_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_done <= reads_sent);

  a_change_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_seq_req_valid && (sweep_seq_req.op == SeqOpRead)) |->
      sweep_seq_req.change_level ==
        (!read_seen_q || (sweep_seq_req.level != previous_level_q)));

  a_read_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_seq_req_valid && (sweep_seq_req.op == SeqOpRead)) |->
      (sweep_seq_req.ctx.level == sweep_seq_req.level) &&
      (sweep_seq_req.ctx.first_of_page == (sweep_seq_req.ctx.read_index == '0)) &&
      (sweep_seq_req.ctx.first_of_level == (sweep_seq_req.ctx.repeat_index == '0)) &&
      (!sweep_seq_req.ctx.last_of_page || sweep_seq_req.ctx.last_of_level));

  // ---------------------------------------------------------------------------
  // Job end
  // ---------------------------------------------------------------------------
  a_invalid_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_wr_job_valid && (sweep_wr_job.status == StatusInvalid)) |->
      !request_seen_q && !acquire_seen_q && !fetch_seen_q && !stop_seen_q &&
      (sweep_wr_job.pages_done == '0) && !sweep_wr_job.write_record);

  a_ok_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_wr_job_valid && (sweep_wr_job.status == StatusOk)) |->
      !stop_seen_q && (sweep_wr_job.pages_done == desc_q.page_count) &&
      (sweep_wr_job.reads_done == reads_sent) && sweep_wr_job.write_record);

  a_error_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sweep_wr_job_valid && (sweep_wr_job.status != StatusOk) &&
     (sweep_wr_job.status != StatusInvalid)) |->
      stop_seen_q && !sweep_wr_job.hist_dump && !sweep_wr_job.llr);

  a_held_needs_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_wr_job_valid |-> !sweep_wr_job.held || sweep_wr_job.set_used);

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) abort_age_q < AgeBits'(AbortLimit));

  a_abort_quiet_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_armed_q && (abort_age_q >= AgeBits'(IdleEarly))
      && (delta_quiet_from_q <= AgeBits'(QuietEarly))
      && (writer_quiet_from_q <= AgeBits'(WriterQuiet)) |-> !sweep_regs_busy);

  a_abort_quiet_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_armed_q && (abort_age_q >= AgeBits'(IdleLate))
      && (delta_quiet_from_q <= AgeBits'(QuietLate))
      && (writer_quiet_from_q <= AgeBits'(WriterQuiet)) |-> !sweep_regs_busy);

endmodule

bind ryg_sweep_ctrl ryg_sweep_ctrl_chk u_chk (.*);
