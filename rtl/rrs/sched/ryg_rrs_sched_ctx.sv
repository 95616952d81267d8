// =============================================================================
// ryg_rrs_sched_ctx.sv
// Context table and attempt policy of the scheduler
// =============================================================================

module ryg_rrs_sched_ctx
  import ryg_rrs_pkg::*;
  import ryg_rrs_sched_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic [   StepCountBits-1:0] retry_steps,
    input logic [VerdictTimerBits-1:0] verdict_timeout,

    // Starts
    input logic       start_valid,
    input rrs_start_t start,

    // Picks, one strobe per context
    input logic [CtxCount-1:0] pick_dout,
    input logic [CtxCount-1:0] pick_read,
    input logic                pick_buffer,
    input logic [ TagBits-1:0] pick_tag,

    // Progress of the operations
    input logic [CtxCount-1:0] read_done,
    input logic [CtxCount-1:0] due,
    input logic [CtxCount-1:0] burst_ok,
    input logic [CtxCount-1:0] cut,
    input logic [CtxCount-1:0] restart,
    input logic [CtxCount-1:0] tag_drop,

    // Last beat of a delivery on the LLR stream
    input logic               ended_valid,
    input logic [TagBits-1:0] ended_tag,

    // Matched verdicts
    input logic                match_valid,
    input logic [ CtxBits-1:0] match_ctx,
    input logic                match_pass,
    input logic [InfoBits-1:0] match_info,

    // Ends decided outside the table
    input logic        [CtxCount-1:0] end_mask,
    input rrs_status_e [CtxCount-1:0] end_status,

    // Table state
    output ctx_view_t  [CtxCount-1:0]               views,
    output rrs_start_t [CtxCount-1:0]               reqs,
    output logic       [CtxCount-1:0][CtxCount-1:0] older,
    // Verdict timers that expire, and those at zero whether or not a verdict
    // matches them in the same cycle
    output logic       [CtxCount-1:0]               expire,
    output logic       [CtxCount-1:0]               expire_due,

    // Results
    output logic            [CtxCount-1:0] done,
    output rrs_ctx_result_t [CtxCount-1:0] results
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  ctx_view_t   [CtxCount-1:0]                       view_q;
  ctx_view_t   [CtxCount-1:0]                       view_d;
  rrs_start_t  [CtxCount-1:0]                       req_q;
  logic        [CtxCount-1:0][VerdictTimerBits-1:0] timer_q;
  logic        [CtxCount-1:0][VerdictTimerBits-1:0] timer_d;
  rrs_status_e [CtxCount-1:0]                       status_q;
  rrs_status_e [CtxCount-1:0]                       status_d;
  logic        [CtxCount-1:0][        InfoBits-1:0] info_q;
  logic        [CtxCount-1:0][        InfoBits-1:0] info_d;
  logic        [CtxCount-1:0][        CtxCount-1:0] older_q;
  logic        [CtxCount-1:0]                       start_hit;

  function automatic logic [StepBits-1:0] step_after(input logic [StepBits-1:0] step,
                                                     input logic [StepCountBits-1:0] steps);
    if (StepCountBits'(step) + 1'b1 >= steps) return '0;
    return step + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Next state per context
  // ---------------------------------------------------------------------------
  always_comb begin
    view_d     = view_q;
    timer_d    = timer_q;
    status_d   = status_q;
    info_d     = info_q;
    expire     = '0;
    expire_due = '0;

    for (int c = 0; c < CtxCount; c++) begin
      start_hit[c] = start_valid && (start.ctx == CtxBits'(c));

      // Timer, held until the delivery's last beat is sent
      if (view_q[c].phase == CtxVerdict && view_q[c].sent && timer_q[c] != '0) begin
        timer_d[c] = timer_q[c] - 1'b1;
      end
      expire_due[c] = (view_q[c].phase == CtxVerdict) && (verdict_timeout != '0) &&
          (timer_q[c] == '0);
      expire[c] = expire_due[c] && !(match_valid && match_ctx == CtxBits'(c));

      unique case (view_q[c].phase)
        CtxIdle: ;

        CtxWait: begin
          if (pick_read[c]) begin
            view_d[c].phase = CtxRead;
            if (view_q[c].soft_next) begin
              if (!view_q[c].soft_started) begin
                view_d[c].soft_started = 1'b1;
                view_d[c].buffer_valid = 1'b1;
                view_d[c].buffer       = pick_buffer;
              end
            end else begin
              view_d[c].step = view_q[c].next_step;
              if (view_q[c].fresh) begin
                view_d[c].attempts = view_q[c].attempts + 1'b1;
                view_d[c].fresh    = 1'b0;
              end
            end
          end
        end

        CtxRead: begin
          if (cut[c]) view_d[c].phase = CtxWait;
          else if (read_done[c]) view_d[c].phase = CtxSense;
        end

        CtxSense: begin
          if (due[c]) view_d[c].phase = CtxDue;
        end

        CtxDue: begin
          if (burst_ok[c]) begin
            view_d[c].phase = CtxWait;
          end else if (pick_dout[c]) begin
            view_d[c].phase = CtxOut;
            if (ctx_delivering(view_q[c]) && !view_q[c].tag_valid) begin
              view_d[c].tag_valid = 1'b1;
              view_d[c].tag       = pick_tag;
            end
          end else if (tag_drop[c]) begin
            view_d[c].tag_valid = 1'b0;
          end
        end

        CtxOut: begin
          if (restart[c]) begin
            view_d[c].phase    = CtxWait;
            view_d[c].soft_pos = '0;
          end else if (cut[c]) begin
            view_d[c].phase = CtxDue;
          end else if (burst_ok[c]) begin
            view_d[c].phase = CtxWait;
          end
        end

        CtxVerdict: begin
          if (match_valid && match_ctx == CtxBits'(c)) begin
            info_d[c]           = match_info;
            view_d[c].tag_valid = 1'b0;
            if (match_pass) begin
              view_d[c].phase = CtxPost;
              status_d[c]     = RrsOk;
            end else if (view_q[c].soft_next) begin
              view_d[c].phase = CtxPost;
              status_d[c]     = RrsUncorrectable;
            end else if (view_q[c].attempts < req_q[c].hard_limit) begin
              view_d[c].phase     = CtxWait;
              view_d[c].fresh     = 1'b1;
              view_d[c].next_step = step_after(view_q[c].step, retry_steps);
            end else if (req_q[c].soft_enable && req_q[c].soft_range_fail) begin
              view_d[c].phase = CtxPost;
              status_d[c]     = RrsSoftRange;
            end else if (req_q[c].soft_enable) begin
              view_d[c].phase     = CtxWait;
              view_d[c].soft_next = 1'b1;
              view_d[c].soft_pos  = '0;
            end else begin
              view_d[c].phase = CtxPost;
              status_d[c]     = RrsUncorrectable;
            end
          end else if (expire[c]) begin
            view_d[c].phase     = CtxPost;
            view_d[c].tag_valid = 1'b0;
            status_d[c]         = RrsVerdictTimeout;
          end else if (ended_valid && view_q[c].tag_valid && view_q[c].tag == ended_tag) begin
            view_d[c].sent = 1'b1;
            timer_d[c]     = verdict_timeout;
          end
        end

        CtxPost: view_d[c].phase = CtxIdle;

        default: view_d[c].phase = CtxIdle;
      endcase

      // Delivery end of a burst in Out, or of one that a flush cut a cycle late.
      // Its LLR beats leave the data path a few cycles later, so the timer is
      // loaded here and held until the last one is sent.
      if (burst_ok[c] && view_q[c].phase inside {CtxOut, CtxDue}) begin
        if (ctx_delivering(view_q[c])) begin
          view_d[c].phase = CtxVerdict;
          view_d[c].sent  = 1'b0;
          timer_d[c]      = verdict_timeout;
          if (view_q[c].soft_next) view_d[c].buffer_valid = 1'b0;
        end else begin
          view_d[c].soft_pos = view_q[c].soft_pos + 1'b1;
        end
      end

      // Start
      if (start_hit[c]) begin
        view_d[c].phase        = CtxWait;
        view_d[c].die          = start.die;
        view_d[c].fresh        = 1'b1;
        view_d[c].soft_next    = (start.hard_limit == '0);
        view_d[c].soft_started = 1'b0;
        view_d[c].soft_pos     = '0;
        view_d[c].attempts     = '0;
        view_d[c].step         = start.history_step;
        view_d[c].next_step    = start.history_step;
        view_d[c].buffer_valid = 1'b0;
        view_d[c].buffer       = 1'b0;
        view_d[c].tag_valid    = 1'b0;
        view_d[c].tag          = '0;
        view_d[c].sent         = 1'b0;
        info_d[c]              = '0;
        status_d[c]            = RrsOk;
        if (start.hard_limit == '0 && start.soft_range_fail) begin
          view_d[c].phase = CtxPost;
          status_d[c]     = RrsSoftRange;
        end
      end

      // Ends from errors, die timeouts and abort
      if (end_mask[c] && (start_hit[c] || ctx_running(view_q[c].phase))) begin
        view_d[c].phase        = CtxPost;
        view_d[c].buffer_valid = 1'b0;
        view_d[c].tag_valid    = 1'b0;
        status_d[c]            = end_status[c];
      end
      if (view_d[c].phase == CtxPost) begin
        view_d[c].buffer_valid = 1'b0;
        view_d[c].tag_valid    = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_q   <= '0;
      timer_q  <= '0;
      status_q <= {CtxCount{RrsOk}};
      info_q   <= '0;
    end else begin
      view_q   <= view_d;
      timer_q  <= timer_d;
      status_q <= status_d;
      info_q   <= info_d;
    end
  end

  for (genvar c = 0; c < CtxCount; c++) begin : g_request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_q[c] <= '0;
      end else if (start_hit[c]) begin
        req_q[c] <= start;
      end
    end
  end

  // Acceptance order, row i column j set when i was started before j
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (start_valid) begin
      for (int c = 0; c < CtxCount; c++) begin
        older_q[c][start.ctx] <= (CtxBits'(c) != start.ctx);
        older_q[start.ctx][c] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign views = view_q;
  assign reqs  = req_q;
  assign older = older_q;

  always_comb begin
    for (int c = 0; c < CtxCount; c++) begin
      done[c]                 = (view_q[c].phase == CtxPost);
      results[c].info         = info_q[c];
      results[c].soft_started = view_q[c].soft_started;
      results[c].step         = view_q[c].step;
      results[c].attempts     = view_q[c].attempts;
      results[c].status       = status_q[c];
    end
  end

endmodule
