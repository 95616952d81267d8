// =============================================================================
// ryg_rrs_sched.sv
// Context scheduler: dies, operations, errors, abort and restore
// =============================================================================

module ryg_rrs_sched
  import ryg_pkg::cell_mode_e;
  import ryg_rrs_pkg::*;
  import ryg_rrs_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers, of which the watchdog, status masks and template fields
    // belong to other units
    // verilator lint_off UNUSEDSIGNAL
    input rrs_cfg_t regs_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic     regs_sched_abort,
    input logic     regs_sched_restore,

    // Intake
    input  logic                            intake_sched_start_valid,
    input  rrs_start_t                      intake_sched_start,
    output logic            [ CtxCount-1:0] sched_intake_done,
    output rrs_ctx_result_t [ CtxCount-1:0] sched_intake_result,
    output logic                            sched_intake_hold,
    output logic                            sched_regs_history_write,
    output logic            [GroupBits-1:0] sched_regs_history_group,
    output logic            [ StepBits-1:0] sched_regs_history_step,

    // Level unit and command walker
    output logic                        sched_levels_op_valid,
    input  logic                        levels_sched_op_ready,
    output rrs_op_t                     sched_levels_op,
    output logic         [DieCount-1:0] sched_levels_invalidate,
    output logic                        sched_cmd_flush,
    input  logic                        cmd_sched_op_done_valid,
    // The operation register names the finished operation, and the checker
    // compares the report with it. A timeout is blamed by its die.
    // verilator lint_off UNUSEDSIGNAL
    input  rrs_op_done_t                cmd_sched_op_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        cmd_sched_timeout_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  rrs_timeout_t                cmd_sched_timeout,
    // verilator lint_on UNUSEDSIGNAL

    // Data path reports
    input logic                           data_sched_poll_valid,
    input rrs_poll_result_t               data_sched_poll,
    input logic                           data_sched_burst_end_valid,
    input rrs_burst_end_t                 data_sched_burst_end,
    input logic                           data_sched_first_beat_valid,
    input logic             [CtxBits-1:0] data_sched_first_beat_ctx,

    // Decoder
    input  logic                llr_valid,
    input  logic                llr_last,
    input  logic [ TagBits-1:0] llr_tag,
    input  logic                llr_credit,
    input  logic                vrd_valid,
    output logic                vrd_ready,
    input  logic [ TagBits-1:0] vrd_tag,
    input  logic                vrd_pass,
    input  logic [InfoBits-1:0] vrd_info,

    // Status and events
    output rrs_status_t sched_regs_status,
    output rrs_events_t sched_regs_events
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Context table
  ctx_view_t   [   CtxCount-1:0]               views;
  rrs_start_t  [   CtxCount-1:0]               reqs;
  logic        [   CtxCount-1:0][CtxCount-1:0] older;
  logic        [   CtxCount-1:0]               expire;
  logic        [   CtxCount-1:0]               expire_due;
  logic        [   CtxCount-1:0]               read_done;
  logic        [   CtxCount-1:0]               due;
  logic        [   CtxCount-1:0]               burst_ok;
  logic        [   CtxCount-1:0]               cut;
  logic        [   CtxCount-1:0]               restart;
  logic        [   CtxCount-1:0]               tag_drop;
  logic        [   CtxCount-1:0]               end_mask;
  rrs_status_e [   CtxCount-1:0]               end_status;
  logic        [   CtxCount-1:0]               running;

  // Deliveries
  logic                                        credit_ok;
  logic                                        tag_ok;
  logic        [    TagBits-1:0]               free_tag;
  logic                                        settle_busy;
  logic                                        settle_fire;
  logic        [ CreditBits-1:0]               credits;
  logic        [   TagCount-1:0]               tags_reserved;
  logic                                        match_valid;
  logic        [    CtxBits-1:0]               match_ctx;
  logic                                        match_pass;
  logic        [   InfoBits-1:0]               match_info;
  logic                                        verdict_late;
  logic                                        verdict_stray;
  logic                                        take_valid;
  logic                                        ended_valid;
  logic        [   TagCount-1:0]               release_tags;
  logic        [   TagCount-1:0]               keep_tags;

  // Dies
  logic        [   DieCount-1:0]               known_q;
  logic        [   DieCount-1:0]               polling_q;
  logic        [   DieCount-1:0]               known_d;
  logic        [   DieCount-1:0]               owner_valid;
  logic        [   DieCount-1:0][ CtxBits-1:0] owner_ctx;
  logic        [   DieCount-1:0]               owner_sense;
  logic        [   DieCount-1:0]               need;
  logic        [   DieCount-1:0]               poll_ok;

  // Poll result
  logic                                        status_fail;
  logic        [   DieCount-1:0]               die_timeout_unknown;
  logic        [   DieCount-1:0]               die_timeout_owner;

  // Operation
  logic                                        op_valid_q;
  logic                                        op_busy_q;
  rrs_op_t                                     op_q;
  rrs_op_t                                     op_d;
  logic                                        op_load;
  logic                                        op_done;
  logic                                        pick_enable;
  logic                                        pick_valid;
  pick_class_e                                 pick_class;
  logic        [    DieBits-1:0]               pick_die;
  logic        [    CtxBits-1:0]               pick_ctx;
  logic        [   CtxCount-1:0]               pick_dout;
  logic        [   CtxCount-1:0]               pick_read;
  ctx_view_t                                   pick_view;
  // Die, ctx and latched check values of the request are not part of an operation
  // verilator lint_off UNUSEDSIGNAL
  rrs_start_t                                  pick_req;
  // verilator lint_on UNUSEDSIGNAL
  logic                                        pick_buffer;
  logic        [BufferCount-1:0]               buffers_taken;
  logic                                        stale_q;
  logic                                        stale_d;

  // Errors and flush
  logic        [   DieCount-1:0]               error_die;
  rrs_status_e [   DieCount-1:0]               error_status;
  logic                                        flush_now;
  logic        [   DieCount-1:0]               cut_die;
  logic                                        flush_q;
  logic        [   DieCount-1:0]               invalidate_q;

  // Abort and restore
  logic                                        abort_start;
  logic                                        aborting_q;
  logic                                        abort_window;
  logic                                        abort_done;
  // The soft read order, padded to a power of two so every position indexes it
  localparam logic [(1<<SoftIndexBits)-1:0][SoftIndexBits-1:0] SoftOrderPadded = {
    SoftIndexBits'(0), SoftOrder
  };
  logic                         verdict_valid_q;
  rrs_verdict_t                 verdict_q;
  logic                         restore_busy;
  logic                         restore_active;
  logic                         restore_polling;
  logic         [  DieBits-1:0] restore_die;
  logic                         restore_issue;
  cell_mode_e                   restore_mode;
  logic                         restore_end;
  logic                         restore_failed;

  // Events
  rrs_events_t                  events_d;
  rrs_events_t                  events_q;
  logic                         history_write_q;
  logic         [GroupBits-1:0] history_group_q;
  logic         [ StepBits-1:0] history_step_q;

  // ---------------------------------------------------------------------------
  // Context table, deliveries and arbitration
  // ---------------------------------------------------------------------------
  ryg_rrs_sched_ctx u_ctx (
      .clk            (clk),
      .rst_n          (rst_n),
      .retry_steps    (regs_cfg.retry_steps),
      .verdict_timeout(regs_cfg.verdict_timeout),
      .start_valid    (intake_sched_start_valid),
      .start          (intake_sched_start),
      .pick_dout      (pick_dout),
      .pick_read      (pick_read),
      .pick_buffer    (pick_buffer),
      .pick_tag       (free_tag),
      .read_done      (read_done),
      .due            (due),
      .burst_ok       (burst_ok),
      .cut            (cut),
      .restart        (restart),
      .tag_drop       (tag_drop),
      .ended_valid    (ended_valid),
      .ended_tag      (llr_tag),
      .match_valid    (match_valid),
      .match_ctx      (match_ctx),
      .match_pass     (match_pass),
      .match_info     (match_info),
      .end_mask       (end_mask),
      .end_status     (end_status),
      .views          (views),
      .reqs           (reqs),
      .older          (older),
      .expire         (expire),
      .expire_due     (expire_due),
      .done           (sched_intake_done),
      .results        (sched_intake_result)
  );

  ryg_rrs_sched_deliv u_deliv (
      .clk             (clk),
      .rst_n           (rst_n),
      .llr_credit      (llr_credit),
      .vrd_valid       (verdict_valid_q),
      .vrd_tag         (verdict_q.tag),
      .vrd_pass        (verdict_q.pass),
      .vrd_info        (verdict_q.info),
      .views           (views),
      .take_valid      (take_valid),
      .take_ctx        (pick_ctx),
      .first_beat_valid(data_sched_first_beat_valid),
      .first_beat_ctx  (data_sched_first_beat_ctx),
      .ended_valid     (ended_valid),
      .ended_tag       (llr_tag),
      .flush           (flush_now),
      .release_tags    (release_tags),
      .keep_tags       (keep_tags),
      .credit_ok       (credit_ok),
      .tag_ok          (tag_ok),
      .free_tag        (free_tag),
      .settle_busy     (settle_busy),
      .settle_fire     (settle_fire),
      .tag_drop        (tag_drop),
      .credits         (credits),
      .tags_reserved   (tags_reserved),
      .match_valid     (match_valid),
      .match_ctx       (match_ctx),
      .match_pass      (match_pass),
      .match_info      (match_info),
      .verdict_late    (verdict_late),
      .verdict_stray   (verdict_stray)
  );

  ryg_rrs_sched_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .views      (views),
      .older      (older),
      .die_known  (known_q),
      .poll_ok    (poll_ok),
      .credit_ok  (credit_ok),
      .tag_ok     (tag_ok),
      .buffer_ok  (!(&buffers_taken)),
      .settle_busy(settle_busy),
      .enable     (pick_enable),
      .pick_valid (pick_valid),
      .pick_class (pick_class),
      .pick_die   (pick_die),
      .pick_ctx   (pick_ctx),
      .pick_dout  (pick_dout),
      .pick_read  (pick_read)
  );

  // Reset is the only time the decoder may not hand over a verdict
  assign vrd_ready = rst_n;

  // Verdict register
  // The verdict port feeds the tag match and the credit count through a flop,
  // which keeps the input delay out of the match path. The verdict timer
  // expires a cycle later to match, so a verdict in the expiry cycle at the
  // port is still matched.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
      verdict_q       <= '0;
    end else begin
      verdict_valid_q <= vrd_valid && vrd_ready;
      if (vrd_valid && vrd_ready) begin
        verdict_q <= '{tag: vrd_tag, pass: vrd_pass, info: vrd_info};
      end
    end
  end

  // A delivery ends in the cycle its last or closing beat is sent
  assign ended_valid = llr_valid && llr_last;

  // ---------------------------------------------------------------------------
  // Ownership and waiters
  // ---------------------------------------------------------------------------
  always_comb begin
    owner_valid   = '0;
    owner_ctx     = '0;
    owner_sense   = '0;
    need          = '0;
    buffers_taken = '0;
    for (int c = 0; c < CtxCount; c++) begin
      running[c] = ctx_running(views[c].phase);
      if (ctx_owns(views[c].phase)) begin
        owner_valid[views[c].die] = 1'b1;
        owner_ctx[views[c].die]   = CtxBits'(c);
      end
      if (views[c].phase == CtxSense) owner_sense[views[c].die] = 1'b1;
      if (views[c].phase inside {CtxWait, CtxSense, CtxDue}) need[views[c].die] = 1'b1;
      if (views[c].buffer_valid) buffers_taken[views[c].buffer] = 1'b1;
    end
    if (restore_polling) need[restore_die] = 1'b1;

  end

  assign pick_buffer = buffers_taken[0];

  // ---------------------------------------------------------------------------
  // Errors, cuts and flush
  // ---------------------------------------------------------------------------
  assign op_done = cmd_sched_op_done_valid && op_busy_q && !op_valid_q;

  // A sensing owner fails on ready and fail even when a flush left its die
  // unknown, because the poll still reports the owner's array read
  assign status_fail = data_sched_poll_valid && data_sched_poll.ready &&
      data_sched_poll.fail && owner_sense[data_sched_poll.die];

  always_comb begin
    error_die    = '0;
    error_status = '{default: RrsPhyTimeout};
    if (status_fail) begin
      error_die[data_sched_poll.die]    = 1'b1;
      error_status[data_sched_poll.die] = RrsStatusFail;
    end
    if (data_sched_burst_end_valid && data_sched_burst_end.length_error) begin
      error_die[data_sched_burst_end.die]    = 1'b1;
      error_status[data_sched_burst_end.die] = RrsPhyLength;
    end
    if (cmd_sched_timeout_valid) begin
      error_die[cmd_sched_timeout.die]    = 1'b1;
      error_status[cmd_sched_timeout.die] = RrsPhyTimeout;
    end
  end

  assign flush_now = (|error_die) || abort_start;

  // Dies whose operation a flush cuts: the one in progress, every outstanding
  // data-out and every outstanding poll
  always_comb begin
    cut_die = '0;
    if (op_busy_q && !op_done) cut_die[op_q.die] = 1'b1;
    for (int c = 0; c < CtxCount; c++) begin
      if (views[c].phase == CtxOut) cut_die[views[c].die] = 1'b1;
    end
    cut_die = cut_die | polling_q;
  end

  // ---------------------------------------------------------------------------
  // Context events
  // ---------------------------------------------------------------------------
  always_comb begin
    read_done    = '0;
    due          = '0;
    burst_ok     = '0;
    cut          = '0;
    restart      = '0;
    end_mask     = '0;
    end_status   = '{default: RrsAborted};
    release_tags = '0;
    keep_tags    = '0;

    if (op_done && op_q.kind == OpRead) read_done[op_q.ctx] = 1'b1;

    // Poll results that make a data-out due
    if (data_sched_poll_valid && data_sched_poll.ready && owner_valid[data_sched_poll.die] &&
        !status_fail) begin
      due[owner_ctx[data_sched_poll.die]] = 1'b1;
    end

    // Burst ends
    if (data_sched_burst_end_valid && !data_sched_burst_end.length_error &&
        data_sched_burst_end.kind != DoutPoll &&
        views[data_sched_burst_end.ctx].phase inside {CtxOut, CtxDue} &&
        views[data_sched_burst_end.ctx].die == data_sched_burst_end.die) begin
      burst_ok[data_sched_burst_end.ctx] = 1'b1;
    end

    // Die timeouts
    for (int c = 0; c < CtxCount; c++) begin
      if (die_timeout_unknown[views[c].die] && views[c].phase inside {CtxWait, CtxSense, CtxDue}) begin
        end_mask[c]   = 1'b1;
        end_status[c] = RrsDieTimeout;
      end
    end
    for (int d = 0; d < DieCount; d++) begin
      if (die_timeout_owner[d]) begin
        end_mask[owner_ctx[d]]   = 1'b1;
        end_status[owner_ctx[d]] = RrsDieTimeout;
      end
    end

    // PHY errors end the owner of the die, or with no owner every request
    // waiting for the die, whose poll failed
    if (!restore_active) begin
      for (int d = 0; d < DieCount; d++) begin
        if (error_die[d] && owner_valid[d]) begin
          end_mask[owner_ctx[d]]   = 1'b1;
          end_status[owner_ctx[d]] = error_status[d];
        end
      end
      for (int c = 0; c < CtxCount; c++) begin
        if (error_die[views[c].die] && !owner_valid[views[c].die] &&
            views[c].phase == CtxWait) begin
          end_mask[c]   = 1'b1;
          end_status[c] = error_status[views[c].die];
        end
      end
    end

    // Operations cut by a flush run again
    if (flush_now && !abort_start) begin
      if (op_busy_q && !op_done && op_q.kind inside {OpRead, OpDataOut} &&
          !end_mask[op_q.ctx]) begin
        cut[op_q.ctx] = 1'b1;
      end
      for (int c = 0; c < CtxCount; c++) begin
        if (views[c].phase == CtxOut && !end_mask[c] && !burst_ok[c]) cut[c] = 1'b1;

        // A soft update read whose DOUT was issued may have changed part of the
        // buffer, and no report says whether a beat came, so the soft attempt
        // starts again at its first read
        if (cut[c] && views[c].soft_next && views[c].soft_pos != '0 && !ctx_delivering(
                views[c]
            ) &&
                !(op_busy_q && !op_done && op_q.ctx == CtxBits'(c) && op_q.kind == OpDataOut)) begin
          restart[c] = 1'b1;
        end
      end
    end

    // Abort, and starts that arrive while it runs
    if (abort_start) begin
      for (int c = 0; c < CtxCount; c++) begin
        if (running[c]) begin
          end_mask[c]   = 1'b1;
          end_status[c] = RrsAborted;
        end
      end
    end
    if (intake_sched_start_valid && abort_window) begin
      end_mask[intake_sched_start.ctx]   = 1'b1;
      end_status[intake_sched_start.ctx] = RrsAborted;
    end

    // Delivery tags of ended and cut contexts
    for (int c = 0; c < CtxCount; c++) begin
      if (views[c].tag_valid && end_mask[c]) release_tags[views[c].tag] = 1'b1;
      if (views[c].tag_valid && cut[c] && views[c].phase == CtxOut) keep_tags[views[c].tag] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Die state and poll timers
  // ---------------------------------------------------------------------------
  ryg_rrs_sched_die u_die (
      .clk                (clk),
      .rst_n              (rst_n),
      .poll_delay         (regs_cfg.poll_delay),
      .poll_interval      (regs_cfg.poll_interval),
      .poll_limit         (regs_cfg.poll_limit),
      .need               (need),
      .owner_sense        (owner_sense),
      .read_done_valid    (op_done && op_q.kind == OpRead),
      .read_done_die      (op_q.die),
      .poll_pick_valid    (pick_valid && pick_class == PickPoll),
      .pick_die           (pick_die),
      .poll_valid         (data_sched_poll_valid),
      .poll_die           (data_sched_poll.die),
      .poll_ready         (data_sched_poll.ready),
      .flush              (flush_now),
      .error_die          (error_die),
      .cut_die            (cut_die),
      .abort              (abort_start),
      .known              (known_q),
      .known_next         (known_d),
      .poll_ok            (poll_ok),
      .polling            (polling_q),
      .die_timeout_unknown(die_timeout_unknown),
      .die_timeout_owner  (die_timeout_owner),
      .invalidate         (invalidate_q)
  );

  // ---------------------------------------------------------------------------
  // Pick and operation register
  // ---------------------------------------------------------------------------
  // Candidates are registered, so a pick waits one cycle after any event that
  // changes context or die state. A timer at zero is such an event whether or
  // not a verdict matches it, since the verdict is one too.
  assign stale_d = intake_sched_start_valid || cmd_sched_op_done_valid || data_sched_poll_valid ||
      data_sched_burst_end_valid || cmd_sched_timeout_valid || verdict_valid_q || regs_sched_abort ||
      settle_fire || (|expire_due) || flush_q;

  assign pick_enable = !op_busy_q && !stale_q && !stale_d && !aborting_q &&
      (!restore_active || restore_polling);

  assign pick_view = views[pick_ctx];
  assign pick_req = reqs[pick_ctx];
  always_comb begin
    take_valid = 1'b0;
    for (int c = 0; c < CtxCount; c++) begin
      if (pick_dout[c] && ctx_delivering(views[c]) && !views[c].tag_valid) take_valid = 1'b1;
    end
  end

  always_comb begin
    op_d            = '0;
    op_d.ctx        = pick_ctx;
    op_d.die        = pick_die;
    op_d.row        = pick_req.row;
    op_d.column     = pick_req.column;
    op_d.beats      = pick_req.beats;
    op_d.mode       = pick_req.mode;
    op_d.level_mask = pick_req.level_mask;
    op_d.group      = pick_req.group;
    op_d.soft_read  = pick_view.soft_next;
    op_d.soft_index = SoftOrderPadded[pick_view.soft_pos];
    op_d.soft_step  = pick_req.soft_step;
    op_d.llr_table  = pick_req.llr_table;
    op_d.step       = pick_view.soft_next ? pick_req.history_step : pick_view.next_step;
    op_d.buffer     = pick_view.buffer_valid ? pick_view.buffer : pick_buffer;
    op_d.tag        = pick_view.tag_valid ? pick_view.tag : free_tag;
    if (!pick_view.soft_next) op_d.dout_kind = DoutHard;
    else if (pick_view.soft_pos == '0) op_d.dout_kind = DoutSoftFirst;
    else if (ctx_delivering(pick_view)) op_d.dout_kind = DoutSoftLast;
    else op_d.dout_kind = DoutSoftMid;

    unique case (pick_class)
      PickDataOut: op_d.kind = OpDataOut;
      PickPoll: begin
        op_d           = '0;
        op_d.kind      = OpPoll;
        op_d.die       = pick_die;
        op_d.ctx       = owner_ctx[pick_die];
        op_d.beats     = CwBeatBits'(1);
        op_d.dout_kind = DoutPoll;
      end
      default: begin
        op_d.kind = OpRead;
        op_d.tag  = '0;
      end
    endcase

    // Restore operation of one mode
    if (restore_issue) begin
      op_d           = '0;
      op_d.kind      = OpRestore;
      op_d.die       = restore_die;
      op_d.mode      = restore_mode;
      op_d.dout_kind = DoutPoll;
    end
  end

  assign op_load = pick_valid || restore_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_busy_q  <= 1'b0;
      stale_q    <= 1'b0;
    end else begin
      stale_q <= stale_d;
      if (flush_now) begin
        op_valid_q <= 1'b0;
        op_busy_q  <= 1'b0;
      end else if (op_load) begin
        op_valid_q <= 1'b1;
        op_busy_q  <= 1'b1;
      end else begin
        if (levels_sched_op_ready) op_valid_q <= 1'b0;
        if (op_done) op_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
    end else if (op_load && !flush_now) begin
      op_q <= op_d;
    end
  end

  assign sched_levels_op_valid = op_valid_q;
  assign sched_levels_op       = op_q;

  // ---------------------------------------------------------------------------
  // Flush and invalidation
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_now;
    end
  end

  assign sched_cmd_flush = flush_q;
  assign sched_levels_invalidate = invalidate_q;

  // ---------------------------------------------------------------------------
  // Abort and restore
  // ---------------------------------------------------------------------------
  ryg_rrs_sched_ctrl u_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_sched_abort   (regs_sched_abort),
      .regs_sched_restore (regs_sched_restore),
      .die_last           (regs_cfg.die_last),
      .restore_modes      (regs_cfg.restore_modes),
      .work_busy          ((|running) || op_busy_q),
      .op_busy            (op_busy_q),
      .op_done            (op_done),
      .flush_pending      (flush_q),
      .settle_busy        (settle_busy),
      .error_die          (error_die),
      .known              (known_q),
      .known_next         (known_d),
      .die_timeout_unknown(die_timeout_unknown),
      .abort_start        (abort_start),
      .aborting           (aborting_q),
      .abort_window       (abort_window),
      .abort_done         (abort_done),
      .restore_busy       (restore_busy),
      .restore_active     (restore_active),
      .restore_polling    (restore_polling),
      .restore_die        (restore_die),
      .restore_issue      (restore_issue),
      .restore_mode       (restore_mode),
      .restore_end        (restore_end),
      .restore_failed     (restore_failed)
  );

  assign sched_intake_hold = aborting_q || restore_busy;

  // ---------------------------------------------------------------------------
  // Events and history
  // ---------------------------------------------------------------------------
  always_comb begin
    events_d = '0;
    events_d.array_read = op_done && op_q.kind == OpRead;
    events_d.poll = op_done && op_q.kind == OpPoll;
    events_d.retry        = pick_valid && pick_class == PickRead && !pick_view.soft_next &&
        pick_view.fresh && (pick_view.attempts != '0);
    events_d.soft_attempt = pick_valid && pick_class == PickRead && pick_view.soft_next &&
        !pick_view.soft_started;
    events_d.verdict_pass = match_valid && match_pass;
    events_d.verdict_fail = match_valid && !match_pass;
    events_d.verdict_stray = verdict_stray;
    events_d.verdict_late = verdict_late;
    events_d.verdict_timeout = |(expire & ~end_mask);
    events_d.phy_error = |error_die;
    events_d.die_timeout = (|die_timeout_unknown) || (|die_timeout_owner);
    events_d.abort_done = abort_done;
    events_d.restore_done = restore_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q        <= '0;
      history_write_q <= 1'b0;
      history_group_q <= '0;
      history_step_q  <= '0;
    end else begin
      events_q <= events_d;
      history_write_q <= match_valid && match_pass && !views[match_ctx].soft_next &&
          regs_cfg.history_enable && !abort_start;
      if (match_valid) begin
        history_group_q <= reqs[match_ctx].group;
        history_step_q  <= views[match_ctx].step;
      end
    end
  end

  assign sched_regs_events        = events_q;
  assign sched_regs_history_write = history_write_q;
  assign sched_regs_history_group = history_group_q;
  assign sched_regs_history_step  = history_step_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin
    sched_regs_status                 = '0;
    sched_regs_status.contexts_active = running;
    sched_regs_status.dies_owned      = owner_valid;
    sched_regs_status.dies_unknown    = ~known_q;
    sched_regs_status.credits         = credits;
    sched_regs_status.tags_reserved   = tags_reserved;
    sched_regs_status.buffers_taken   = buffers_taken;
    sched_regs_status.aborting        = aborting_q;
    sched_regs_status.restore_busy    = restore_busy;
    sched_regs_status.restore_failed  = restore_failed;
  end

endmodule
