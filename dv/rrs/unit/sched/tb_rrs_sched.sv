// =============================================================================
// tb_rrs_sched.sv
// Unit testbench of the context scheduler
// =============================================================================

module tb_rrs_sched;

  import ryg_pkg::cell_mode_e;
  import ryg_pkg::ModeTlc;
  import ryg_pkg::RowBits;
  import ryg_pkg::ColumnBits;
  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h5c4e_d001;
  localparam int ReqSlots = 1024;
  localparam int WaitLimit = 6_000;
  localparam int CycleLimit = 2_000_000;
  localparam int AbortLimit = 32;
  localparam int PickBudget = 5;
  localparam int SenseCycles = 40;

  // Cycles from the report of a delivery's last PHY beat, and from the flush
  // request that cuts it, to the LLR beat that ends the delivery
  localparam int LastBeatDelay = SoftLatency + 1;
  localparam int CloseBeatDelay = SoftLatency + 3;

  localparam int SoftOrderTb[7] = '{3, 2, 4, 1, 5, 0, 6};

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;

  rrs_cfg_t                         regs_cfg;
  logic                             regs_sched_abort;
  logic                             regs_sched_restore;
  logic                             intake_sched_start_valid;
  rrs_start_t                       intake_sched_start;
  logic             [ CtxCount-1:0] sched_intake_done;
  rrs_ctx_result_t  [ CtxCount-1:0] sched_intake_result;
  logic                             sched_intake_hold;
  logic                             sched_regs_history_write;
  logic             [GroupBits-1:0] sched_regs_history_group;
  logic             [ StepBits-1:0] sched_regs_history_step;
  logic                             sched_levels_op_valid;
  logic                             levels_sched_op_ready;
  rrs_op_t                          sched_levels_op;
  logic             [ DieCount-1:0] sched_levels_invalidate;
  logic                             sched_cmd_flush;
  logic                             cmd_sched_op_done_valid;
  rrs_op_done_t                     cmd_sched_op_done;
  logic                             cmd_sched_timeout_valid;
  rrs_timeout_t                     cmd_sched_timeout;
  logic                             data_sched_poll_valid;
  rrs_poll_result_t                 data_sched_poll;
  logic                             data_sched_burst_end_valid;
  rrs_burst_end_t                   data_sched_burst_end;
  logic                             data_sched_first_beat_valid;
  logic             [  CtxBits-1:0] data_sched_first_beat_ctx;
  logic                             llr_valid;
  logic                             llr_last;
  logic             [  TagBits-1:0] llr_tag;
  logic                             llr_credit;
  logic                             vrd_valid;
  logic                             vrd_ready;
  logic             [  TagBits-1:0] vrd_tag;
  logic                             vrd_pass;
  logic             [ InfoBits-1:0] vrd_info;
  rrs_status_t                      sched_regs_status;
  rrs_events_t                      sched_regs_events;

  always #5 clk = ~clk;

  ryg_rrs_sched u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .regs_cfg                   (regs_cfg),
      .regs_sched_abort           (regs_sched_abort),
      .regs_sched_restore         (regs_sched_restore),
      .intake_sched_start_valid   (intake_sched_start_valid),
      .intake_sched_start         (intake_sched_start),
      .sched_intake_done          (sched_intake_done),
      .sched_intake_result        (sched_intake_result),
      .sched_intake_hold          (sched_intake_hold),
      .sched_regs_history_write   (sched_regs_history_write),
      .sched_regs_history_group   (sched_regs_history_group),
      .sched_regs_history_step    (sched_regs_history_step),
      .sched_levels_op_valid      (sched_levels_op_valid),
      .levels_sched_op_ready      (levels_sched_op_ready),
      .sched_levels_op            (sched_levels_op),
      .sched_levels_invalidate    (sched_levels_invalidate),
      .sched_cmd_flush            (sched_cmd_flush),
      .cmd_sched_op_done_valid    (cmd_sched_op_done_valid),
      .cmd_sched_op_done          (cmd_sched_op_done),
      .cmd_sched_timeout_valid    (cmd_sched_timeout_valid),
      .cmd_sched_timeout          (cmd_sched_timeout),
      .data_sched_poll_valid      (data_sched_poll_valid),
      .data_sched_poll            (data_sched_poll),
      .data_sched_burst_end_valid (data_sched_burst_end_valid),
      .data_sched_burst_end       (data_sched_burst_end),
      .data_sched_first_beat_valid(data_sched_first_beat_valid),
      .data_sched_first_beat_ctx  (data_sched_first_beat_ctx),
      .llr_valid                  (llr_valid),
      .llr_last                   (llr_last),
      .llr_tag                    (llr_tag),
      .llr_credit                 (llr_credit),
      .vrd_valid                  (vrd_valid),
      .vrd_ready                  (vrd_ready),
      .vrd_tag                    (vrd_tag),
      .vrd_pass                   (vrd_pass),
      .vrd_info                   (vrd_info),
      .sched_regs_status          (sched_regs_status),
      .sched_regs_events          (sched_regs_events)
  );

  // ---------------------------------------------------------------------------
  // Request records
  // ---------------------------------------------------------------------------
  typedef struct {
    rrs_start_t      start;
    int              pass_at;
    int              verdict_delay;
    bit              stray_before;
    int              deliveries;
    int              attempts;
    int              last_step;
    bit              soft_seen;
    int              soft_pos;
    bit              expect_new;
    bit              waiting;
    int              tag;
    logic [15:0]     info;
    logic [15:0]     prev_info;
    bit              done;
    rrs_ctx_result_t result;
    int              start_cycle;
    int              done_cycle;
    int              first_read_cycle;
    int              first_burst_cycle;
    int              last_burst_cycle;
    int              fail_cycle;
  } tb_req_t;

  typedef struct {
    int          due;
    int          tag;
    bit          pass;
    logic [15:0] info;
    int          req;
  } tb_verdict_t;

  typedef struct {
    rrs_op_t op;
    int      req;
    bit      length_error;
  } tb_dout_t;

  tb_req_t     reqs                [ReqSlots];
  int          req_count;
  int          ctx_req             [CtxCount];
  int          cycle;
  int          errors;
  int          seed;

  // Stimulus requests, consumed by the environment at the falling edge
  int          start_queue         [       $];
  int          abort_request;
  int          restore_request;
  int          credit_grants;
  tb_verdict_t stray_queue         [       $];
  int          timeout_die;
  int          timeout_ctx;
  int          length_error_req;

  // Walker and level unit model
  bit          env_op_busy;
  rrs_op_t     env_op;
  int          env_op_left;
  int          op_ready_random;
  bit          presented_prev;
  rrs_op_t     presented_op;
  tb_dout_t    dout_queue          [       $];
  bit          burst_active;
  tb_dout_t    burst;
  int          burst_beat;
  int          burst_wait;
  bit          burst_first_sent;
  int          op_log_kind         [       $];
  int          op_log_die          [       $];
  int          op_log_ctx          [       $];
  int          op_log_cycle        [       $];
  int          op_log_tag          [       $];
  int          last_beat_cycles    [       $];
  int          last_beat_tags      [       $];

  // Die model
  int          die_ready_at        [DieCount];
  bit          die_stuck           [DieCount];
  bit          die_fail            [DieCount];
  bit          die_known           [DieCount];
  int          die_invalidated     [DieCount];
  int          die_owner           [DieCount];

  // Decoder model
  tb_verdict_t verdicts            [       $];
  int          credit_returns      [       $];
  int          credits_given;

  // Event counts
  int          count_retry;
  int          count_soft;
  int          count_pass;
  int          count_fail;
  int          count_stray;
  int          count_late;
  int          count_timeout;
  int          count_phy_error;
  int          count_die_timeout;
  int          count_abort_done;
  int          count_restore_done;
  int          count_array_read;
  int          count_poll;
  int          count_flush;
  int          count_history;
  int          last_history_group;
  int          last_history_step;
  int          last_verdict_cycle;
  int          last_op_valid_cycle;
  int          restore_ops         [       $];
  int          retry_latency_max;
  int          first_beat_delay;
  int          cut_verdict_delay;
  int          report_cycles       [       $];
  int          report_ctxs         [       $];
  bit          trace;
  string       case_name;
  int          invalidate_seen;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic bit delivering(rrs_dout_kind_e kind);
    return kind == DoutHard || kind == DoutSoftLast;
  endfunction

  function automatic int random_range(int low, int high);
    return low + ($urandom() % (high - low + 1));
  endfunction

  // Expected completion of a request that only sees verdicts, from the
  // attempt policy of the specification
  function automatic void expected_policy(int r, output rrs_status_e status, output int attempts,
                                          output int step_expected, output bit soft_expected);
    int hard_limit;
    int steps;
    int h;
    hard_limit = reqs[r].start.hard_limit;
    steps = regs_cfg.retry_steps;
    h = reqs[r].start.history_step;
    soft_expected = 0;
    if (reqs[r].pass_at >= 0 && reqs[r].pass_at < hard_limit) begin
      status   = RrsOk;
      attempts = reqs[r].pass_at + 1;
    end else begin
      attempts = hard_limit;
      if (reqs[r].start.soft_enable && reqs[r].start.soft_range_fail) begin
        status = RrsSoftRange;
      end else if (reqs[r].start.soft_enable) begin
        soft_expected = 1;
        status = (reqs[r].pass_at == hard_limit) ? RrsOk : RrsUncorrectable;
      end else begin
        status = RrsUncorrectable;
      end
    end
    step_expected = (attempts == 0) ? h : (h + attempts - 1) % steps;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment at the falling edge
  // ---------------------------------------------------------------------------
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  // A hung case would otherwise wait in one of the loops that step until an
  // event, so the whole run is bounded in cycles.
  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $display("ERROR cycle %0d: testbench cycle watchdog expired", cycle);
      $display("FAIL rrs-sched");
      $fatal(1, "cycle watchdog");
    end
  end

  always @(negedge clk) begin
    bit flush_seen;
    bit accept;
    int r;

    // Pulses last one cycle
    regs_sched_abort            = 1'b0;
    regs_sched_restore          = 1'b0;
    intake_sched_start_valid    = 1'b0;
    cmd_sched_op_done_valid     = 1'b0;
    cmd_sched_timeout_valid     = 1'b0;
    data_sched_poll_valid       = 1'b0;
    data_sched_burst_end_valid  = 1'b0;
    data_sched_first_beat_valid = 1'b0;
    llr_valid                   = 1'b0;
    llr_last                    = 1'b0;
    llr_credit                  = 1'b0;
    vrd_valid                   = 1'b0;

    if (rst_n) begin
      flush_seen = sched_cmd_flush;

      // Completions
      for (int c = 0; c < CtxCount; c++) begin
        if (sched_intake_done[c]) begin
          r = ctx_req[c];
          if (r < 0) begin
            fail($sformatf("completion of free context %0d", c));
          end else begin
            reqs[r].done       = 1;
            reqs[r].result     = sched_intake_result[c];
            reqs[r].done_cycle = cycle;
            reqs[r].waiting    = 0;
            ctx_req[c]         = -1;
            for (int d = 0; d < DieCount; d++) if (die_owner[d] == r) die_owner[d] = -1;
            if (sched_intake_result[c].status == RrsDieTimeout) mark_unknown(reqs[r].start.die);
          end
        end
      end

      // Events
      if (sched_regs_events.retry) count_retry++;
      if (sched_regs_events.soft_attempt) count_soft++;
      if (sched_regs_events.verdict_pass) count_pass++;
      if (sched_regs_events.verdict_fail) count_fail++;
      if (sched_regs_events.verdict_stray) count_stray++;
      if (sched_regs_events.verdict_late) count_late++;
      if (sched_regs_events.verdict_timeout) count_timeout++;
      if (sched_regs_events.phy_error) count_phy_error++;
      if (sched_regs_events.die_timeout) count_die_timeout++;
      if (sched_regs_events.abort_done) count_abort_done++;
      if (sched_regs_events.restore_done) count_restore_done++;
      if (sched_regs_events.array_read) count_array_read++;
      if (sched_regs_events.poll) count_poll++;
      if (sched_regs_events.accepted || sched_regs_events.completed || sched_regs_events.invalid ||
          sched_regs_events.delivery || sched_regs_events.stray_beat) begin
        fail("event of another unit raised");
      end
      if (sched_regs_history_write) begin
        count_history++;
        last_history_group = sched_regs_history_group;
        last_history_step  = sched_regs_history_step;
      end
      if (sched_levels_op_valid) last_op_valid_cycle = cycle;
      for (int d = 0; d < DieCount; d++) begin
        if (sched_levels_invalidate[d]) die_invalidated[d] = cycle;
      end

      // Flush: the walker drops its job, the level unit its operation and the
      // data path its DOUT queue
      if (flush_seen) begin
        count_flush++;
        invalidate_seen = invalidate_seen | sched_levels_invalidate;
        if (sched_levels_invalidate == '0) fail("flush without invalidation");
        if (presented_prev) mark_cut(presented_op, 0);
        if (env_op_busy) mark_cut(env_op, 0);
        if (burst_active) begin
          mark_cut(burst.op, 1);
          if (burst_first_sent && delivering(burst.op.dout_kind)) begin
            send_last_beat(burst.op.tag, cycle + CloseBeatDelay);
            owe_verdict(burst.op.tag, -1, cycle + CloseBeatDelay);
          end
        end
        foreach (dout_queue[i]) mark_cut(dout_queue[i].op, 1);
        env_op_busy  = 0;
        burst_active = 0;
        dout_queue.delete();
      end

      if (trace) begin
        if (sched_levels_op_valid && levels_sched_op_ready) begin
          $display("%0d op kind %0d ctx %0d die %0d tag %0d dout %0d", cycle, sched_levels_op.kind,
                   sched_levels_op.ctx, sched_levels_op.die, sched_levels_op.tag,
                   sched_levels_op.dout_kind);
        end
        if (data_sched_poll_valid) begin
          $display("%0d poll die %0d ready %0d", cycle, data_sched_poll.die, data_sched_poll.ready);
        end
        if (sched_intake_done != '0) $display("%0d done %b", cycle, sched_intake_done);
        if (sched_cmd_flush) $display("%0d flush %b", cycle, sched_levels_invalidate);
        if (cmd_sched_timeout_valid) $display("%0d timeout", cycle);
        if (intake_sched_start_valid)
          $display(
              "%0d start ctx %0d die %0d", cycle, intake_sched_start.ctx, intake_sched_start.die
          );
      end

      // Operation handshake, which transfers at the next rising edge
      if (env_op_busy) begin
        env_op_left--;
        if (env_op_left == 0) begin
          env_op_busy             = 0;
          cmd_sched_op_done_valid = 1'b1;
          cmd_sched_op_done.kind  = env_op.kind;
          cmd_sched_op_done.ctx   = env_op.ctx;
          cmd_sched_op_done.die   = env_op.die;
          op_finished(env_op);
        end
      end
      levels_sched_op_ready = !env_op_busy && !cmd_sched_op_done_valid &&
          (op_ready_random == 0 || ($urandom() % 4) != 0);
      accept = sched_levels_op_valid && levels_sched_op_ready;
      presented_prev = sched_levels_op_valid && !levels_sched_op_ready;
      presented_op = sched_levels_op;
      if (accept) begin
        check_op(sched_levels_op);
        env_op_busy = 1;
        env_op      = sched_levels_op;
        env_op_left = random_range(2, 5);
      end

      // Data path
      if (!burst_active && dout_queue.size() != 0) begin
        burst            = dout_queue.pop_front();
        burst_active     = 1;
        burst_beat       = 0;
        burst_wait       = 2;
        burst_first_sent = 0;
      end else if (burst_active) begin
        if (burst_wait > 0) begin
          burst_wait--;
        end else begin
          burst_beat++;
          run_burst();
        end
      end

      // Last and closing LLR beats
      if (last_beat_cycles.size() != 0 && last_beat_cycles[0] <= cycle) begin
        void'(last_beat_cycles.pop_front());
        llr_valid = 1'b1;
        llr_last  = 1'b1;
        llr_tag   = TagBits'(last_beat_tags.pop_front());
      end

      // First-beat reports held back, which a flush does not drop
      if (report_cycles.size() != 0 && report_cycles[0] <= cycle) begin
        void'(report_cycles.pop_front());
        data_sched_first_beat_valid = 1'b1;
        data_sched_first_beat_ctx   = CtxBits'(report_ctxs.pop_front());
      end

      // Decoder
      if (verdicts.size() != 0 && verdicts[0].due <= cycle) begin
        tb_verdict_t v;
        v                  = verdicts.pop_front();
        vrd_valid          = 1'b1;
        vrd_tag            = TagBits'(v.tag);
        vrd_pass           = v.pass;
        vrd_info           = v.info;
        last_verdict_cycle = cycle;
        if (v.req >= 0 && reqs[v.req].waiting && reqs[v.req].tag == v.tag) begin
          reqs[v.req].prev_info = reqs[v.req].info;
          reqs[v.req].info      = v.info;
          reqs[v.req].waiting   = 0;
          if (!v.pass) begin
            reqs[v.req].expect_new = 1;
            reqs[v.req].fail_cycle = cycle;
          end
        end
        credit_returns.push_back(cycle + 3);
      end else if (stray_queue.size() != 0) begin
        tb_verdict_t v;
        v         = stray_queue.pop_front();
        vrd_valid = 1'b1;
        vrd_tag   = TagBits'(v.tag);
        vrd_pass  = v.pass;
        vrd_info  = v.info;
      end
      if (credit_returns.size() != 0 && credit_returns[0] <= cycle) begin
        void'(credit_returns.pop_front());
        llr_credit = 1'b1;
      end else if (credit_grants > 0) begin
        credit_grants--;
        credits_given++;
        llr_credit = 1'b1;
      end

      // Stimulus
      if (start_queue.size() != 0 && !sched_intake_hold) begin
        r                          = start_queue.pop_front();
        intake_sched_start_valid   = 1'b1;
        intake_sched_start         = reqs[r].start;
        ctx_req[reqs[r].start.ctx] = r;
        reqs[r].start_cycle        = cycle;
      end
      if (abort_request != 0) begin
        abort_request    = 0;
        regs_sched_abort = 1'b1;
      end
      if (restore_request != 0) begin
        restore_request    = 0;
        regs_sched_restore = 1'b1;
      end
      if (timeout_die >= 0) begin
        cmd_sched_timeout_valid = 1'b1;
        cmd_sched_timeout.die   = DieBits'(timeout_die);
        cmd_sched_timeout.ctx   = CtxBits'(timeout_ctx);
        cmd_sched_timeout.burst = 1'b0;
        mark_error_die(timeout_die);
        timeout_die = -1;
      end
      if (regs_sched_abort && (sched_regs_status.contexts_active != '0 || env_op_busy ||
                               sched_regs_status.restore_busy)) begin
        for (int d = 0; d < DieCount; d++) begin
          mark_unknown(d);
          die_owner[d] = -1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment steps
  // ---------------------------------------------------------------------------
  function automatic void mark_unknown(int d);
    die_known[d] = 0;
  endfunction

  function automatic void mark_error_die(int d);
    mark_unknown(d);
    if (die_owner[d] >= 0) die_owner[d] = -1;
  endfunction

  // Outstanding marks an operation whose DOUT was already issued
  function automatic void mark_cut(rrs_op_t op, bit outstanding);
    int r;
    mark_unknown(op.die);
    if (op.kind == OpRead) die_owner[op.die] = -1;
    if (outstanding && op.kind == OpDataOut && op.dout_kind == DoutSoftMid) begin
      r = ctx_req[op.ctx];
      if (r >= 0) reqs[r].soft_pos = 0;
      die_owner[op.die] = -1;
    end
  endfunction

  // Verdict of a delivery whose last or closing beat is sent in cycle sent
  function automatic void owe_verdict(int tag, int r, int sent);
    tb_verdict_t v;
    v.due  = sent + cut_verdict_delay;
    v.tag  = tag;
    v.pass = 1'b0;
    v.info = 16'hdead;
    v.req  = r;
    verdicts.push_back(v);
  endfunction

  function automatic void check_op(rrs_op_t op);
    int r;
    op_log_kind.push_back(op.kind);
    op_log_die.push_back(op.die);
    op_log_ctx.push_back(op.ctx);
    op_log_cycle.push_back(cycle);
    op_log_tag.push_back(op.tag);
    if (op.kind == OpRestore) begin
      restore_ops.push_back(op.die * 4 + op.mode);
      if (!die_known[op.die]) fail("restore operation on a die of unknown state");
      return;
    end
    if (op.kind == OpPoll) begin
      if (op.dout_kind != DoutPoll) fail("poll without DoutPoll");
      return;
    end
    r = ctx_req[op.ctx];
    if (r < 0) begin
      fail($sformatf("operation for free context %0d", op.ctx));
      return;
    end
    if (!die_known[op.die])
      fail($sformatf("operation %0d on die %0d of unknown state", op.kind, op.die));
    if (op.die != reqs[r].start.die || op.row != reqs[r].start.row ||
        op.column != reqs[r].start.column || op.beats != reqs[r].start.beats ||
        op.mode != reqs[r].start.mode || op.level_mask != reqs[r].start.level_mask ||
        op.group != reqs[r].start.group || op.llr_table != reqs[r].start.llr_table ||
        op.soft_step != reqs[r].start.soft_step) begin
      fail($sformatf("operation fields differ from request %0d", r));
    end
    if (op.kind == OpRead) begin
      if (die_owner[op.die] >= 0 && die_owner[op.die] != r) begin
        fail($sformatf(
             "read of request %0d on die %0d owned by request %0d", r, op.die, die_owner[op.die]));
      end
      die_owner[op.die] = r;
      if (reqs[r].first_read_cycle < 0) reqs[r].first_read_cycle = cycle;
      if (reqs[r].expect_new && reqs[r].fail_cycle > 0 && die_known[op.die]) begin
        if (cycle - reqs[r].fail_cycle > retry_latency_max) begin
          retry_latency_max = cycle - reqs[r].fail_cycle;
        end
      end
      if (reqs[r].expect_new && (reqs[r].attempts < reqs[r].start.hard_limit)) begin
        reqs[r].attempts++;
        reqs[r].last_step = (reqs[r].start.history_step + reqs[r].attempts - 1) %
            regs_cfg.retry_steps;
        reqs[r].expect_new = 0;
      end else if (reqs[r].expect_new) begin
        reqs[r].soft_seen  = 1;
        reqs[r].expect_new = 0;
      end
      if (reqs[r].soft_seen) begin
        if (!op.soft_read) fail("soft attempt read without soft_read");
        if (op.soft_index != SoftIndexBits'(SoftOrderTb[reqs[r].soft_pos])) begin
          fail($sformatf(
               "soft index %0d, expected %0d", op.soft_index, SoftOrderTb[reqs[r].soft_pos]));
        end
        if (op.step != StepBits'(reqs[r].start.history_step)) fail("soft read step");
      end else begin
        if (op.soft_read) fail("hard read with soft_read");
        if (op.step != StepBits'(reqs[r].last_step)) begin
          fail($sformatf("hard read step %0d, expected %0d", op.step, reqs[r].last_step));
        end
      end
    end else begin
      rrs_dout_kind_e kind;
      if (die_owner[op.die] != r) fail("data-out of a request that does not own its die");
      if (!reqs[r].soft_seen) kind = DoutHard;
      else if (reqs[r].soft_pos == 0) kind = DoutSoftFirst;
      else if (reqs[r].soft_pos == 6) kind = DoutSoftLast;
      else kind = DoutSoftMid;
      if (op.dout_kind != kind) fail($sformatf("dout kind %0d, expected %0d", op.dout_kind, kind));
    end
  endfunction

  function automatic void op_finished(rrs_op_t op);
    tb_dout_t item;
    item.op = op;
    item.req = (op.kind == OpPoll || op.kind == OpRestore) ? -1 : ctx_req[op.ctx];
    item.length_error = (item.req >= 0) && (item.req == length_error_req) && op.kind == OpDataOut;
    unique case (op.kind)
      OpRead: die_ready_at[op.die] = cycle + SenseCycles;
      OpPoll, OpDataOut: dout_queue.push_back(item);
      default: ;
    endcase
  endfunction

  function automatic void run_burst();
    int r;
    r = burst.req;
    if (burst.op.kind == OpPoll) begin
      data_sched_poll_valid = 1'b1;
      data_sched_poll.die   = burst.op.die;
      data_sched_poll.ready = !die_stuck[burst.op.die] && (cycle >= die_ready_at[burst.op.die]);
      data_sched_poll.fail  = die_fail[burst.op.die];
      if (data_sched_poll.ready && !die_known[burst.op.die]) begin
        die_known[burst.op.die] = 1;
      end else if (data_sched_poll.ready && data_sched_poll.fail && die_owner[burst.op.die] >= 0) begin
        mark_error_die(burst.op.die);
      end
      burst_active = 0;
      return;
    end
    if (burst_beat == 1 && delivering(burst.op.dout_kind)) begin
      if (first_beat_delay == 0) begin
        data_sched_first_beat_valid = 1'b1;
        data_sched_first_beat_ctx   = burst.op.ctx;
      end else begin
        report_cycles.push_back(cycle + first_beat_delay);
        report_ctxs.push_back(burst.op.ctx);
      end
      burst_first_sent = 1;
    end
    if (burst_beat > int'(burst.op.beats) || (burst.length_error && burst_beat == 2)) begin
      data_sched_burst_end_valid        = 1'b1;
      data_sched_burst_end.length_error = burst.length_error;
      data_sched_burst_end.kind         = burst.op.dout_kind;
      data_sched_burst_end.ctx          = burst.op.ctx;
      data_sched_burst_end.die          = burst.op.die;
      burst_active                      = 0;
      if (burst.length_error) begin
        length_error_req = -1;
        mark_error_die(burst.op.die);
        if (delivering(burst.op.dout_kind)) begin
          send_last_beat(burst.op.tag, cycle + LastBeatDelay);
          owe_verdict(burst.op.tag, -1, cycle + LastBeatDelay);
        end
        return;
      end
      if (r >= 0) begin
        die_owner[burst.op.die]  = -1;
        reqs[r].last_burst_cycle = cycle;
        if (reqs[r].first_burst_cycle < 0) reqs[r].first_burst_cycle = cycle;
        if (delivering(burst.op.dout_kind)) begin
          tb_verdict_t v;
          bit pass;
          pass = (reqs[r].deliveries == reqs[r].pass_at);
          reqs[r].deliveries++;
          reqs[r].waiting = 1;
          reqs[r].tag     = burst.op.tag;
          v.tag           = burst.op.tag;
          v.pass          = pass;
          v.info          = 16'($urandom());
          v.req           = r;
          v.due           = cycle + LastBeatDelay + reqs[r].verdict_delay;
          send_last_beat(burst.op.tag, cycle + LastBeatDelay);
          if (reqs[r].verdict_delay >= 0) insert_verdict(v);
          if (reqs[r].stray_before) begin
            v.pass = 1'b0;
            v.info = 16'hbad0;
            v.req  = -1;
            v.due  = cycle + LastBeatDelay - 1;
            insert_verdict(v);
          end
        end else begin
          reqs[r].soft_pos++;
        end
      end
    end
  endfunction

  function automatic void send_last_beat(int tag, int at);
    int i;
    i = 0;
    while (i < last_beat_cycles.size() && last_beat_cycles[i] <= at) i++;
    last_beat_cycles.insert(i, at);
    last_beat_tags.insert(i, tag);
  endfunction

  function automatic void insert_verdict(tb_verdict_t v);
    int i;
    i = 0;
    while (i < verdicts.size() && verdicts[i].due <= v.due) i++;
    verdicts.insert(i, v);
  endfunction

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  function automatic int free_ctx();
    bit used[CtxCount];
    foreach (start_queue[i]) used[reqs[start_queue[i]].start.ctx] = 1;
    for (int c = 0; c < CtxCount; c++) begin
      if (ctx_req[c] < 0 && !used[c]) return c;
    end
    return -1;
  endfunction

  // New request; pass_at is the delivery that passes, -1 for none
  function automatic int new_request(int die, int hard_limit, bit soft_enable, int pass_at,
                                     int history = 0, bit soft_range = 0, int group = 0);
    int r;
    r = req_count++;
    reqs[r] = '{default: 0};
    reqs[r].start.die = DieBits'(die);
    reqs[r].start.row = RowBits'($urandom());
    reqs[r].start.column = ColumnBits'($urandom());
    reqs[r].start.beats = CwBeatBits'(random_range(1, 12));
    reqs[r].start.mode = ModeTlc;
    reqs[r].start.level_mask = ModeLevels'($urandom()) | 15'h1;
    reqs[r].start.group = GroupBits'(group);
    reqs[r].start.llr_table = LlrTableBits'($urandom());
    reqs[r].start.hard_limit = HardLimitBits'(hard_limit);
    reqs[r].start.soft_enable = soft_enable;
    reqs[r].start.history_step = StepBits'(history);
    reqs[r].start.soft_step = 8'd3;
    reqs[r].start.soft_range_fail = soft_range;
    reqs[r].pass_at = pass_at;
    reqs[r].verdict_delay = 12;
    reqs[r].expect_new = 1;
    reqs[r].tag = -1;
    reqs[r].first_read_cycle = -1;
    reqs[r].last_burst_cycle = -1;
    reqs[r].first_burst_cycle = -1;
    return r;
  endfunction

  task automatic start_request(int r);
    int c;
    c = free_ctx();
    while (c < 0) begin
      step(1);
      c = free_ctx();
    end
    reqs[r].start.ctx = CtxBits'(c);
    start_queue.push_back(r);
    step(1);
  endtask

  task automatic wait_done(int r);
    int limit;
    limit = cycle + WaitLimit;
    while (!reqs[r].done && cycle < limit) step(1);
    if (!reqs[r].done) fail($sformatf("request %0d never completed", r));
  endtask

  task automatic wait_idle();
    int limit;
    limit = cycle + WaitLimit;
    while ((sched_regs_status.contexts_active != '0 || start_queue.size() != 0 ||
            sched_regs_status.aborting || sched_regs_status.restore_busy) && cycle < limit) begin
      step(1);
    end
    if (cycle >= limit) fail("scheduler never went idle");
    step(8);
  endtask

  // Completion against the request's own record
  function automatic void check_record(int r, string name);
    if (!reqs[r].done) return;
    if (reqs[r].result.attempts != AttemptBits'(reqs[r].attempts)) begin
      fail($sformatf(
           "%s: attempts %0d, expected %0d", name, reqs[r].result.attempts, reqs[r].attempts));
    end
    if (reqs[r].result.step != StepBits'(reqs[r].attempts == 0 ? reqs[r].start.history_step :
                                         reqs[r].last_step)) begin
      fail($sformatf("%s: step %0d", name, reqs[r].result.step));
    end
    if (reqs[r].result.soft_started != reqs[r].soft_seen) fail($sformatf("%s: soft flag", name));
    // A verdict that meets its timeout or an abort at the port may be late or
    // matched, so either info is accepted there
    if (reqs[r].result.info != reqs[r].info &&
        !((reqs[r].result.status inside {RrsVerdictTimeout, RrsAborted}) &&
          reqs[r].result.info == reqs[r].prev_info))
      fail($sformatf("%s: info %h, expected %h", name, reqs[r].result.info, reqs[r].info));
  endfunction

  // Completion against the attempt policy
  function automatic void check_policy(int r, string name);
    rrs_status_e status;
    int attempts;
    int step_expected;
    bit soft_expected;
    expected_policy(r, status, attempts, step_expected, soft_expected);
    if (!reqs[r].done) begin
      fail($sformatf("%s: not completed", name));
      return;
    end
    if (reqs[r].result.status != status) begin
      fail($sformatf("%s: status %0d, expected %0d", name, reqs[r].result.status, status));
    end
    if (reqs[r].result.attempts != AttemptBits'(attempts)) begin
      fail($sformatf("%s: attempts %0d, expected %0d", name, reqs[r].result.attempts, attempts));
    end
    if (reqs[r].result.step != StepBits'(step_expected)) begin
      fail($sformatf("%s: step %0d, expected %0d", name, reqs[r].result.step, step_expected));
    end
    if (reqs[r].result.soft_started != soft_expected) fail($sformatf("%s: soft_started", name));
    check_record(r, name);
  endfunction

  function automatic void check_status(int r, rrs_status_e status, string name);
    if (!reqs[r].done) fail($sformatf("%s: not completed", name));
    else if (reqs[r].result.status != status) begin
      fail($sformatf("%s: status %0d, expected %0d", name, reqs[r].result.status, status));
    end
    check_record(r, name);
  endfunction

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    step(3);
    start_queue.delete();
    verdicts.delete();
    credit_returns.delete();
    stray_queue.delete();
    dout_queue.delete();
    op_log_kind.delete();
    op_log_die.delete();
    op_log_ctx.delete();
    op_log_cycle.delete();
    op_log_tag.delete();
    last_beat_cycles.delete();
    last_beat_tags.delete();
    restore_ops.delete();
    for (int c = 0; c < CtxCount; c++) ctx_req[c] = -1;
    for (int d = 0; d < DieCount; d++) begin
      die_ready_at[d]    = 0;
      die_stuck[d]       = 0;
      die_fail[d]        = 0;
      die_known[d]       = 0;
      die_invalidated[d] = -1;
      die_owner[d]       = -1;
    end
    env_op_busy = 0;
    burst_active = 0;
    presented_prev = 0;
    abort_request = 0;
    restore_request = 0;
    credit_grants = 0;
    credits_given = 0;
    timeout_die = -1;
    length_error_req = -1;
    op_ready_random = 0;
    first_beat_delay = 0;
    cut_verdict_delay = 6;
    report_cycles.delete();
    report_ctxs.delete();
    regs_cfg = '0;
    regs_cfg.die_last = 2'd3;
    regs_cfg.retry_steps = 6'd8;
    regs_cfg.poll_delay = 16'd10;
    regs_cfg.poll_interval = 16'd6;
    regs_cfg.poll_limit = 16'd0;
    regs_cfg.verdict_timeout = '0;
    regs_cfg.restore_modes = 4'b0000;
    levels_sched_op_ready = 1'b0;
    {count_retry, count_soft, count_pass, count_fail, count_stray, count_late} = '0;
    {count_timeout, count_phy_error, count_die_timeout, count_abort_done} = '0;
    {count_restore_done, count_array_read, count_poll, count_flush, count_history} = '0;
    step(1);
    @(negedge clk);
    rst_n = 1'b1;
    step(2);
  endtask

  function automatic int ops_of(int kind, int die);
    int n;
    n = 0;
    foreach (op_log_kind[i]) if (op_log_kind[i] == kind && (die < 0 || op_log_die[i] == die)) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic case_hard_pass();
    int r;
    reset_all();
    credit_grants = 2;
    regs_cfg.history_enable = 1'b1;
    r = new_request(1, 3, 0, 0, 5, 0, 7);
    start_request(r);
    wait_done(r);
    check_policy(r, "hard pass");
    if (count_history != 1 || last_history_group != 7 || last_history_step != 5) begin
      fail("hard pass: history write");
    end
    if (ops_of(OpPoll, 1) < 2) fail("hard pass: die of unknown state not polled first");
    if (count_array_read != 1 || count_retry != 0) fail("hard pass: events");
    wait_idle();
  endtask

  task automatic case_retry_wrap();
    int r;
    reset_all();
    credit_grants = 2;
    regs_cfg.retry_steps = 6'd5;
    retry_latency_max = 0;
    r = new_request(0, 6, 0, 4, 3);
    start_request(r);
    wait_done(r);
    check_policy(r, "retry wrap");
    if (count_retry != 4) fail($sformatf("retry wrap: %0d retry events", count_retry));
    if (count_history != 0) fail("retry wrap: history written while disabled");
    if (retry_latency_max > PickBudget) begin
      fail($sformatf("retry wrap: failing verdict to read took %0d cycles", retry_latency_max));
    end

    // Last hard attempt fails without soft
    r = new_request(0, 3, 0, -1, 4);
    start_request(r);
    wait_done(r);
    check_policy(r, "hard uncorrectable");
    wait_idle();
  endtask

  task automatic case_soft();
    int r;
    reset_all();
    credit_grants = 2;
    regs_cfg.history_enable = 1'b1;
    r = new_request(2, 2, 1, 2, 1);
    start_request(r);
    wait_done(r);
    check_policy(r, "soft pass");
    if (count_soft != 1) fail("soft pass: soft_attempt events");
    if (count_history != 0) fail("soft pass: history written for a soft pass");

    r = new_request(2, 1, 1, -1, 6);
    start_request(r);
    wait_done(r);
    check_policy(r, "soft fail");

    r = new_request(3, 0, 1, 0, 2);
    start_request(r);
    wait_done(r);
    check_policy(r, "soft only");
    wait_idle();
    if (sched_regs_status.buffers_taken != '0) fail("soft: buffer left taken");
  endtask

  task automatic case_soft_range();
    int r;
    int ops;
    reset_all();
    credit_grants = 2;
    r = new_request(0, 1, 1, -1, 2, 1);
    start_request(r);
    wait_done(r);
    check_policy(r, "soft range after hard");
    ops = op_log_kind.size();
    r   = new_request(0, 0, 1, -1, 2, 1);
    start_request(r);
    wait_done(r);
    check_policy(r, "soft range at once");
    if (op_log_kind.size() != ops) fail("soft range at once: operations issued");
    wait_idle();
  endtask

  task automatic case_one_die_order();
    int a;
    int b;
    int c;
    int d;
    int e;
    reset_all();
    credit_grants = 4;
    a = new_request(3, 2, 0, 1);
    b = new_request(3, 1, 0, 0);
    start_request(a);
    start_request(b);
    wait_done(a);
    wait_done(b);
    check_policy(a, "order a");
    check_policy(b, "order b");
    if (reqs[a].first_read_cycle > reqs[b].first_read_cycle) fail("order: younger read first");
    if (reqs[b].first_read_cycle < reqs[a].first_burst_cycle) fail("order: die shared");
    if (reqs[b].first_read_cycle - reqs[a].first_burst_cycle > PickBudget) begin
      fail($sformatf(
           "order: burst end to next read took %0d cycles",
           reqs[b].first_read_cycle - reqs[a].first_burst_cycle
           ));
    end

    c = new_request(3, 1, 0, 0);
    d = new_request(3, 1, 0, 0);
    e = new_request(3, 1, 0, 0);
    reqs[c].verdict_delay = 40;
    start_request(c);
    start_request(d);
    start_request(e);
    wait_done(c);
    wait_done(d);
    wait_done(e);
    check_policy(c, "order c");
    check_policy(d, "order d");
    check_policy(e, "order e");
    if (!(reqs[c].first_read_cycle < reqs[d].first_read_cycle &&
          reqs[d].first_read_cycle < reqs[e].first_read_cycle)) begin
      fail("order: reads not in acceptance order");
    end
    wait_idle();
  endtask

  task automatic case_buffers();
    int p;
    int q;
    int a;
    int b;
    int c;
    int d;
    reset_all();
    credit_grants = 4;

    // Both buffers held on dies 1 and 2, an older soft request on die 0 waits
    // for one while a younger hard request of die 0 runs
    p = new_request(1, 0, 1, 0);
    q = new_request(2, 0, 1, 0);
    b = new_request(0, 0, 1, 0);
    a = new_request(0, 1, 0, 0);
    start_request(p);
    start_request(q);
    step(60);
    start_request(b);
    start_request(a);
    wait_done(a);
    wait_done(b);
    wait_done(p);
    wait_done(q);
    check_policy(p, "buffers p");
    check_policy(q, "buffers q");
    check_policy(a, "buffers a");
    check_policy(b, "buffers b");
    if (reqs[a].done_cycle > reqs[p].done_cycle || reqs[a].done_cycle > reqs[q].done_cycle) begin
      fail("buffers: request behind a buffer wait was blocked");
    end
    wait_idle();

    // Two dies: younger holders on each die, older requests fail into soft
    a = new_request(0, 1, 1, 1);
    c = new_request(1, 1, 1, 1);
    b = new_request(0, 0, 1, 0);
    d = new_request(1, 0, 1, 0);
    reqs[a].verdict_delay = 150;
    reqs[c].verdict_delay = 150;
    start_request(a);
    start_request(c);
    start_request(b);
    start_request(d);
    wait_done(a);
    wait_done(b);
    wait_done(c);
    wait_done(d);
    check_policy(a, "buffers two dies a");
    check_policy(b, "buffers two dies b");
    check_policy(c, "buffers two dies c");
    check_policy(d, "buffers two dies d");
    wait_idle();

    // A buffer holder goes before an older hard retry of its die
    a = new_request(0, 6, 0, -1);
    b = new_request(0, 0, 1, 0);
    start_request(a);
    start_request(b);
    wait_done(a);
    wait_done(b);
    check_policy(a, "holder first a");
    check_policy(b, "holder first b");
    foreach (op_log_kind[i]) begin
      if (op_log_kind[i] == OpRead && op_log_ctx[i] == reqs[a].start.ctx &&
          op_log_cycle[i] > reqs[b].first_read_cycle &&
          op_log_cycle[i] < reqs[b].last_burst_cycle) begin
        fail("holder first: older request read while the holder waited");
      end
    end
    wait_idle();
  endtask

  task automatic wait_op(int kind, int ctx, int count);
    int limit;
    int n;
    limit = cycle + WaitLimit;
    do begin
      n = 0;
      foreach (op_log_kind[i]) if (op_log_kind[i] == kind && op_log_ctx[i] == ctx) n++;
      if (n < count) step(1);
    end while (n < count && cycle < limit);
    if (n < count) fail("operation never issued");
  endtask

  task automatic case_soft_cut();
    int a;
    int b;
    int reads;
    reset_all();
    credit_grants = 2;
    b = new_request(1, 1, 0, 0);
    start_request(b);
    wait_op(OpRead, reqs[b].start.ctx, 1);
    die_stuck[1] = 1;
    a = new_request(0, 0, 1, 0);
    start_request(a);
    wait_op(OpDataOut, reqs[a].start.ctx, 3);
    while (env_op_busy && env_op.kind == OpDataOut) step(1);
    timeout_die = 1;
    timeout_ctx = reqs[b].start.ctx;
    wait_done(b);
    check_status(b, RrsPhyTimeout, "soft cut b");
    wait_done(a);
    check_policy(a, "soft cut a");
    reads = 0;
    foreach (op_log_kind[i]) begin
      if (op_log_kind[i] == OpRead && op_log_ctx[i] == reqs[a].start.ctx) reads++;
    end
    if (reads != 10) fail($sformatf("soft cut: %0d reads, expected 10", reads));
    wait_idle();
  endtask

  // The first-beat report of a beat taken before the flush cycle comes after
  // the flush request
  task automatic case_late_report();
    int a;
    int flush_count;
    reset_all();
    credit_grants = 1;
    first_beat_delay = 4;
    cut_verdict_delay = 30;
    a = new_request(0, 1, 0, 0);
    reqs[a].start.beats = CwBeatBits'(20);
    start_request(a);
    while (!(burst_active && burst_first_sent)) step(1);
    flush_count   = count_flush;
    abort_request = 1;
    wait_done(a);
    check_status(a, RrsAborted, "late report");
    while (sched_regs_status.aborting) step(1);
    if (report_cycles.size() != 0) fail("late report: report not sent before idle");
    if (sched_regs_status.credits != 4'd0) fail("late report: credit of a sent delivery returned");
    if (sched_regs_status.tags_reserved == '0) fail("late report: tag of a sent delivery freed");
    step(60);
    if (count_late != 1) fail("late report: closing verdict not late");
    if (sched_regs_status.credits != 4'd1 || sched_regs_status.tags_reserved != '0) begin
      fail("late report: credit or tag not back after the verdict");
    end
    wait_idle();
  endtask

  // A verdict in the cycle of the VERDICT_TIMEOUT expiry is matched
  task automatic case_timeout_edge();
    int a;
    reset_all();
    credit_grants = 2;
    regs_cfg.verdict_timeout = 24'd40;
    for (int delay = 38; delay <= 41; delay++) begin
      a = new_request(0, 1, 0, 0);
      reqs[a].verdict_delay = delay;
      start_request(a);
      wait_done(a);
      if (delay <= 40) check_policy(a, $sformatf("timeout edge %0d", delay));
      else check_status(a, RrsVerdictTimeout, "timeout edge late");
      step(20);
    end
    if (count_late != 1) fail("timeout edge: late verdicts");
    wait_idle();
  endtask

  // A delivery ends with its last LLR beat: a verdict one cycle before it is
  // stray, and one VERDICT_TIMEOUT - 2 cycles after it is matched
  task automatic case_delivery_end();
    int a;
    int b;
    reset_all();
    credit_grants = 2;
    regs_cfg.verdict_timeout = 24'd40;
    a = new_request(0, 1, 0, 0);
    reqs[a].stray_before = 1;
    reqs[a].start.beats = CwBeatBits'(12);
    start_request(a);
    wait_done(a);
    check_policy(a, "verdict before the last beat");
    if (count_stray != 1) fail($sformatf("verdict before the last beat: %0d stray", count_stray));
    if (count_pass != 1 || count_fail != 0) fail("verdict before the last beat: matched");
    b = new_request(1, 1, 0, 0);
    reqs[b].verdict_delay = 38;
    start_request(b);
    wait_done(b);
    check_policy(b, "verdict VERDICT_TIMEOUT - 2 cycles after the last beat");
    if (count_timeout != 0) fail("verdict VERDICT_TIMEOUT - 2 cycles after the last beat: expired");
    wait_idle();
    if (sched_regs_status.tags_reserved != '0) fail("delivery end: tag left reserved");
  endtask

  // Verdict and abort in one cycle: ABORTED, and the verdict frees its tag
  task automatic case_verdict_abort();
    int a;
    reset_all();
    credit_grants = 1;
    a = new_request(0, 1, 0, 0);
    reqs[a].verdict_delay = 30;
    start_request(a);
    while (!reqs[a].waiting) step(1);
    while (verdicts.size() != 0 && verdicts[0].due > cycle + 1) step(1);
    abort_request = 1;
    wait_done(a);
    check_status(a, RrsAborted, "verdict and abort");
    step(20);
    if (sched_regs_status.tags_reserved != '0) fail("verdict and abort: tag kept");
    if (count_late + count_pass != 1) fail("verdict and abort: verdict not taken");
    wait_idle();
  endtask

  // Reset in mid-traffic, then a request in the first cycle after it
  task automatic case_reset();
    int r;
    int list[$];
    reset_all();
    credit_grants = 3;
    for (int n = 0; n < 6; n++) begin
      r = new_request(n % 4, 2, 1, -1);
      start_request(r);
    end
    step(150);
    reset_all();
    for (int d = 0; d < DieCount; d++) die_ready_at[d] = cycle + 30;
    if (sched_regs_status.credits != '0 || sched_regs_status.tags_reserved != '0 ||
        sched_regs_status.contexts_active != '0 || sched_regs_status.dies_unknown != '1) begin
      fail("reset: state not cleared");
    end
    credit_grants = 2;
    r = new_request(2, 1, 0, 0);
    start_request(r);
    wait_done(r);
    check_policy(r, "reset then request");
    wait_idle();
  endtask

  // Four dies sense at once
  task automatic case_parallel();
    int list[$];
    int first_out;
    int reads;
    reset_all();
    credit_grants = 4;
    for (int d = 0; d < DieCount; d++) list.push_back(new_request(d, 1, 0, 0));
    foreach (list[i]) start_request(list[i]);
    foreach (list[i]) wait_done(list[i]);
    wait_idle();
    op_log_kind.delete();
    op_log_die.delete();
    op_log_ctx.delete();
    op_log_cycle.delete();
    op_log_tag.delete();
    list.delete();
    regs_cfg.poll_delay = 16'd40;
    for (int d = 0; d < DieCount; d++) list.push_back(new_request(d, 1, 0, 0));
    foreach (list[i]) start_request(list[i]);
    foreach (list[i]) wait_done(list[i]);
    foreach (list[i]) check_policy(list[i], "parallel");
    first_out = -1;
    reads = 0;
    foreach (op_log_kind[i]) begin
      if (op_log_kind[i] == OpDataOut && first_out < 0) first_out = i;
      if (op_log_kind[i] == OpRead && first_out < 0) reads++;
    end
    if (reads != DieCount) fail($sformatf("parallel: %0d reads before the first data-out", reads));
    wait_idle();
  endtask

  // Random traffic with aborts at random times
  task automatic case_random_abort();
    int r;
    int list[$];
    int aborted;
    reset_all();
    credit_grants = 2;
    op_ready_random = 1;
    regs_cfg.retry_steps = 6'd3;
    for (int n = 0; n < 80; n++) begin
      int hard_limit;
      hard_limit = random_range(0, 3);
      r = new_request(
          random_range(
              0, 3
          ),
          hard_limit,
          hard_limit == 0 || random_range(
              0, 1
          ) == 1,
          random_range(
              -1, hard_limit + 1
          ),
          random_range(
              0, 2)
      );
      reqs[r].verdict_delay = random_range(1, 40);
      list.push_back(r);
      start_request(r);
      step(random_range(0, 20));
      if (random_range(0, 9) == 0) abort_request = 1;
    end
    foreach (list[i]) wait_done(list[i]);
    aborted = 0;
    foreach (list[i]) begin
      if (reqs[list[i]].result.status == RrsAborted) begin
        aborted++;
        check_record(list[i], $sformatf("random abort %0d", i));
      end else begin
        check_policy(list[i], $sformatf("random abort %0d", i));
      end
    end
    $display("random abort: %0d requests, %0d aborted", list.size(), aborted);
    step(200);
    if (sched_regs_status.tags_reserved != '0) fail("random abort: tags left reserved");
    if (sched_regs_status.credits != 4'd2) fail("random abort: credits lost");
    wait_idle();
  endtask

  // A PHY error on the poll of a die of unknown state ends the requests
  // waiting for the die
  task automatic case_poll_error();
    int a;
    int b;
    reset_all();
    credit_grants = 2;
    a = new_request(2, 1, 0, 0);
    b = new_request(2, 1, 0, 0);
    start_request(a);
    start_request(b);
    while (!(env_op_busy && env_op.kind == OpPoll)) step(1);
    timeout_die = 2;
    timeout_ctx = 0;
    wait_done(a);
    wait_done(b);
    check_status(a, RrsPhyTimeout, "poll error a");
    check_status(b, RrsPhyTimeout, "poll error b");
    if (count_phy_error != 1 || count_flush != 1) fail("poll error: flush and event");
    a = new_request(2, 1, 0, 0);
    start_request(a);
    wait_done(a);
    check_policy(a, "poll error after");
    wait_idle();
  endtask

  // A start in the cycle of an abort pulse, or the cycle after it, is aborted
  task automatic case_abort_start();
    int a;
    int b;
    reset_all();
    credit_grants = 2;
    a = new_request(0, 1, 0, 0);
    b = new_request(1, 1, 0, 0);
    abort_request = 1;
    step(1);
    start_request(a);
    step(4);
    start_request(b);
    wait_done(a);
    wait_done(b);
    check_status(a, RrsAborted, "abort start");
    check_policy(b, "start after the abort");
    wait_idle();
  endtask

  task automatic case_credits();
    int a;
    int b;
    int grant_cycle;
    int tags[$];
    reset_all();

    // No credit: the data-out waits
    a = new_request(0, 1, 0, 0);
    start_request(a);
    step(300);
    if (ops_of(OpDataOut, -1) != 0) fail("credits: data-out without a credit");
    if (!(ops_of(OpRead, 0) == 1)) fail("credits: read missing");
    grant_cycle   = cycle;
    credit_grants = 1;
    wait_done(a);
    check_policy(a, "credits wait");
    foreach (op_log_kind[i]) begin
      if (op_log_kind[i] == OpDataOut && op_log_cycle[i] <= grant_cycle) begin
        fail("credits: data-out before the grant");
      end
    end
    wait_idle();
    if (sched_regs_status.credits != 4'd1) fail("credits: count after the verdict");

    // A flush cuts the data-out before its first beat, which keeps credit and tag
    reset_all();
    credit_grants = 1;
    b = new_request(1, 1, 0, 0);
    start_request(b);
    wait_op(OpRead, reqs[b].start.ctx, 1);
    die_stuck[1] = 1;
    a = new_request(0, 1, 0, 0);
    start_request(a);
    wait_op(OpDataOut, reqs[a].start.ctx, 1);
    timeout_die = 1;
    timeout_ctx = reqs[b].start.ctx;
    wait_done(b);
    check_status(b, RrsPhyTimeout, "cut b");
    wait_done(a);
    check_policy(a, "cut a");
    foreach (op_log_kind[i]) begin
      if (op_log_kind[i] == OpDataOut && op_log_ctx[i] == reqs[a].start.ctx) begin
        tags.push_back(op_log_tag[i]);
      end
    end
    if (tags.size() != 2 || tags[0] != tags[1]) fail("cut: data-out not rerun with its tag");
    if (credits_given != 1) fail("cut: extra credit needed");
    if (count_phy_error != 1) fail("cut: phy_error events");
    wait_idle();

    // Abort before the first beat gives the credit back
    reset_all();
    credit_grants = 1;
    a = new_request(0, 1, 0, 0);
    start_request(a);
    wait_op(OpDataOut, reqs[a].start.ctx, 1);
    abort_request = 1;
    wait_done(a);
    check_status(a, RrsAborted, "abort credit");
    wait_idle();
    if (sched_regs_status.credits != 4'd1) fail("abort credit: credit not returned");
    if (sched_regs_status.tags_reserved != '0) fail("abort credit: tag kept");
    b = new_request(0, 1, 0, 0);
    start_request(b);
    wait_done(b);
    check_policy(b, "abort credit reuse");
    wait_idle();
  endtask

  // A data-out cut before its first beat keeps credit and tag, and its die
  // then times out with no flush: the credit goes back to the count
  task automatic case_cut_timeout();
    int a;
    int b;
    reset_all();
    credit_grants = 1;
    b = new_request(1, 1, 0, 0);
    start_request(b);
    wait_op(OpRead, reqs[b].start.ctx, 1);
    die_stuck[1] = 1;
    a = new_request(0, 1, 0, 0);
    start_request(a);
    wait_op(OpDataOut, reqs[a].start.ctx, 1);
    die_stuck[0] = 1;
    timeout_die  = 1;
    timeout_ctx  = reqs[b].start.ctx;
    wait_done(b);
    check_status(b, RrsPhyTimeout, "cut timeout b");
    regs_cfg.poll_limit = 16'd3;
    wait_done(a);
    check_status(a, RrsDieTimeout, "cut timeout a");
    wait_idle();
    if (sched_regs_status.credits != 4'd1) fail("cut timeout: credit not returned");
    if (sched_regs_status.tags_reserved != '0) fail("cut timeout: tag kept");
  endtask

  task automatic case_late_verdict();
    int a;
    int b;
    int tag_a;
    int tag_b;
    reset_all();
    credit_grants = 2;
    regs_cfg.verdict_timeout = 24'd60;
    a = new_request(0, 1, 0, 0);
    reqs[a].verdict_delay = 200;
    start_request(a);
    wait_done(a);
    check_status(a, RrsVerdictTimeout, "late a");
    if (count_timeout != 1) fail("late: verdict_timeout events");
    tag_a = reqs[a].tag;
    if (!sched_regs_status.tags_reserved[tag_a]) fail("late: tag freed at the timeout");
    b = new_request(0, 1, 0, 0);
    start_request(b);
    if (reqs[b].start.ctx != reqs[a].start.ctx) fail("late: context not reused");
    wait_done(b);
    check_policy(b, "late b");
    tag_b = reqs[b].tag;
    if (tag_a == tag_b) fail("late: tag shared");
    step(250);
    if (count_late != 1) fail($sformatf("late: %0d late events", count_late));
    if (sched_regs_status.tags_reserved != '0) fail("late: tag not freed by the late verdict");
    wait_idle();
  endtask

  task automatic case_stray();
    tb_verdict_t v;
    reset_all();
    v.tag  = 5;
    v.pass = 1;
    v.info = 16'h1234;
    v.req  = -1;
    v.due  = 0;
    stray_queue.push_back(v);
    step(6);
    if (count_stray != 1) fail("stray: event");
    if (sched_regs_status.tags_reserved != '0) fail("stray: tag reserved");
  endtask

  task automatic case_die_timeout();
    int a;
    int b;
    int c;
    int d;
    int polls;
    reset_all();
    credit_grants = 2;
    regs_cfg.poll_limit = 16'd3;
    die_stuck[2] = 1;
    a = new_request(2, 1, 0, 0);
    start_request(a);
    wait_done(a);
    check_status(a, RrsDieTimeout, "die timeout unknown");
    if (ops_of(OpPoll, 2) != 3) fail($sformatf("die timeout: %0d polls", ops_of(OpPoll, 2)));
    if (ops_of(OpRead, 2) != 0) fail("die timeout: read on a busy die");
    if (count_die_timeout != 1) fail("die timeout: event");

    // Owned die
    b = new_request(3, 1, 0, 0);
    start_request(b);
    wait_done(b);
    check_policy(b, "die timeout b");
    if (regs_cfg.poll_limit == 0) fail("die timeout owned: POLL_LIMIT is zero");
    if (sched_regs_status.dies_unknown[3]) fail("die timeout owned: die unknown before the read");
    die_stuck[3] = 1;
    c = new_request(3, 1, 0, 0);
    start_request(c);
    wait_done(c);
    check_status(c, RrsDieTimeout, "die timeout owned");
    if (reqs[c].first_read_cycle < 0) fail("die timeout owned: no read");
    polls = 0;
    foreach (op_log_kind[i]) begin
      if (op_log_kind[i] == OpPoll && op_log_die[i] == 3 &&
          op_log_cycle[i] > reqs[c].first_read_cycle) begin
        polls++;
      end
    end
    if (polls != int'(regs_cfg.poll_limit)) begin
      fail($sformatf("die timeout owned: %0d polls, expected %0d", polls, regs_cfg.poll_limit));
    end
    if (!sched_regs_status.dies_unknown[3]) fail("die timeout owned: die known afterwards");
    die_stuck[3] = 0;
    d = new_request(3, 1, 0, 0);
    start_request(d);
    wait_done(d);
    check_policy(d, "die timeout after");
    wait_idle();
  endtask

  // A flush makes unknown only the dies of operations in progress: an idle
  // die and a die whose request waits for its verdict stay known, and their
  // next reads come without a poll
  task automatic case_flush_known();
    int a;
    int b;
    int c;
    int d;
    int flush_index;
    int limit;
    reset_all();
    credit_grants = 2;
    a = new_request(0, 1, 0, 0);
    start_request(a);
    wait_done(a);
    check_policy(a, "flush known a");
    d = new_request(2, 2, 0, 1);
    reqs[d].verdict_delay = 120;
    start_request(d);
    limit = cycle + WaitLimit;
    while (!reqs[d].waiting && cycle < limit) step(1);
    if (!reqs[d].waiting) fail("flush known: verdict wait not reached");
    if (sched_regs_status.dies_unknown[0] || sched_regs_status.dies_unknown[2]) begin
      fail("flush known: dies unknown before the flush");
    end

    // PHY error on a poll of die 1
    die_stuck[1] = 1;
    b = new_request(1, 1, 0, 0);
    start_request(b);
    while (!(env_op_busy && env_op.kind == OpPoll && env_op.die == 1) && cycle < limit) step(1);
    timeout_die = 1;
    timeout_ctx = reqs[b].start.ctx;
    while (count_flush == 0 && cycle < limit) step(1);
    flush_index = op_log_kind.size();
    step(4);
    if (count_flush != 1) fail("flush known: flushes");
    if (!reqs[d].waiting) fail("flush known: verdict wait left before the flush");
    if (!sched_regs_status.dies_unknown[1]) fail("flush known: die of the poll known");
    if (sched_regs_status.dies_unknown[0]) fail("flush known: idle die made unknown");
    if (sched_regs_status.dies_unknown[2]) fail("flush known: die of a verdict wait made unknown");
    wait_done(b);
    check_status(b, RrsPhyTimeout, "flush known b");
    die_stuck[1] = 0;

    // Next reads of dies 0 and 2
    c = new_request(0, 1, 0, 0);
    start_request(c);
    wait_done(c);
    wait_done(d);
    check_policy(c, "flush known c");
    check_policy(d, "flush known d");
    for (int die = 0; die <= 2; die += 2) begin
      for (int i = flush_index; i < op_log_kind.size(); i++) begin
        if (op_log_die[i] != die) continue;
        if (op_log_kind[i] == OpPoll) fail($sformatf("flush known: die %0d polled", die));
        break;
      end
    end
    if (ops_of(OpRead, 0) != 2 || ops_of(OpRead, 2) != 2) fail("flush known: reads");
    wait_idle();
  endtask

  task automatic case_status_fail();
    int a;
    int b;
    reset_all();
    credit_grants = 2;
    die_fail[1] = 1;
    a = new_request(1, 2, 0, 0);
    start_request(a);
    wait_done(a);
    check_status(a, RrsStatusFail, "status fail");
    if (count_phy_error != 1 || count_flush != 1) fail("status fail: flush and event");
    if (!invalidate_seen[1]) fail("status fail: die not invalidated");
    die_fail[1] = 0;

    // Length error
    b = new_request(1, 2, 0, 0);
    length_error_req = b;
    start_request(b);
    wait_done(b);
    check_status(b, RrsPhyLength, "length error");
    wait_idle();
  endtask

  // Abort with request a in the named phase
  task automatic case_abort(int phase);
    int a;
    int b;
    int c;
    int abort_cycle;
    int done_count;
    int limit;
    reset_all();
    credit_grants = 4;
    a = new_request(0, 2, 0, -1);
    b = new_request(1, 2, 1, -1);
    reqs[a].verdict_delay = 100;
    start_request(a);
    start_request(b);
    limit = cycle + WaitLimit;
    unique case (phase)
      0: step(2);
      1: while (!(env_op_busy && env_op.kind == OpRead) && cycle < limit) step(1);
      2: while (count_array_read == 0 && cycle < limit) step(1);
      3: while (!(env_op_busy && env_op.kind == OpDataOut) && cycle < limit) step(1);
      4: while (!(burst_active && burst_first_sent) && cycle < limit) step(1);
      default: while (!reqs[a].waiting && cycle < limit) step(1);
    endcase
    abort_request = 1;
    done_count = count_abort_done;
    step(1);
    abort_cycle = cycle;
    while (count_abort_done == done_count && cycle < abort_cycle + 64) begin
      step(1);
      if (!sched_intake_hold && count_abort_done == done_count && cycle < abort_cycle + 2) begin
        fail($sformatf("abort %0d: hold low", phase));
      end
    end
    if (cycle - abort_cycle > AbortLimit) begin
      fail($sformatf("abort %0d: idle after %0d cycles", phase, cycle - abort_cycle));
    end
    step(2);
    check_status(a, RrsAborted, $sformatf("abort %0d a", phase));
    check_status(b, RrsAborted, $sformatf("abort %0d b", phase));
    if (sched_levels_op_valid) fail("abort: operation presented after idle");
    step(phase == 5 ? 120 : 20);
    if (phase >= 4 && count_late != 1) fail("abort: cut delivery verdict not late");
    if (sched_regs_status.tags_reserved != '0) fail("abort: tags left reserved");
    if (sched_regs_status.credits != 4'd4) begin
      fail($sformatf("abort %0d: %0d credits", phase, sched_regs_status.credits));
    end
    c = new_request(0, 1, 0, 0);
    start_request(c);
    wait_done(c);
    check_policy(c, $sformatf("abort %0d after", phase));
    wait_idle();
  endtask

  task automatic case_abort_idle();
    reset_all();
    abort_request = 1;
    step(4);
    if (count_abort_done != 1) fail("idle abort: no abort_done");
    if (count_flush != 0) fail("idle abort: flush");
  endtask

  task automatic case_restore();
    int limit;
    reset_all();
    regs_cfg.die_last = 2'd1;
    regs_cfg.restore_modes = 4'b0101;
    regs_cfg.poll_limit = 16'd3;
    die_stuck[1] = 1;
    restore_request = 1;
    step(2);
    if (!sched_intake_hold || !sched_regs_status.restore_busy) fail("restore: not busy");
    limit = cycle + WaitLimit;
    while (count_restore_done == 0 && cycle < limit) step(1);
    if (count_restore_done != 1) fail("restore: no restore_done");
    if (restore_ops.size() != 2 || restore_ops[0] != 0 || restore_ops[1] != 2) begin
      fail($sformatf("restore: %0d operations", restore_ops.size()));
    end
    if (!sched_regs_status.restore_failed) fail("restore: restore_failed clear");
    if (ops_of(OpPoll, 1) != 3 || ops_of(OpPoll, 0) != 1) fail("restore: polls");
    if (ops_of(OpPoll, 2) != 0 || ops_of(OpPoll, 3) != 0) fail("restore: dies past DIE_LAST");
    step(2);
    if (sched_intake_hold) fail("restore: hold left high");

    // A PHY error skips the die
    reset_all();
    regs_cfg.die_last = 2'd1;
    regs_cfg.restore_modes = 4'b0011;
    restore_request = 1;
    while (!(env_op_busy && env_op.kind == OpRestore)) step(1);
    timeout_die = 0;
    timeout_ctx = 0;
    limit = cycle + WaitLimit;
    while (count_restore_done == 0 && cycle < limit) step(1);
    if (count_restore_done != 1 || count_phy_error != 1) fail("restore error: events");
    if (restore_ops.size() != 3 || restore_ops[0] != 0 || restore_ops[1] != 4 ||
        restore_ops[2] != 5) begin
      fail($sformatf("restore error: %0d operations", restore_ops.size()));
    end
    if (sched_regs_status.restore_failed) fail("restore error: restore_failed set");

    // An abort stops a restore
    die_stuck[0] = 1;
    die_stuck[1] = 1;
    regs_cfg.poll_limit = 16'd0;
    restore_request = 1;
    step(30);
    abort_request = 1;
    step(40);
    if (count_abort_done != 1 || count_restore_done != 1) fail("restore abort: events");
    if (sched_regs_status.restore_busy) fail("restore abort: still busy");
  endtask

  // The first read of each die after a restore that wrote its SLC and MLC
  // levels: the die stays known and its cache valid, so the read follows
  task automatic case_restore_read();
    int limit;
    int r[DieCount];
    int restored[DieCount];
    reset_all();
    credit_grants = 4;
    regs_cfg.restore_modes = 4'b0011;
    restore_request = 1;
    step(2);
    limit = cycle + WaitLimit;
    while (count_restore_done == 0 && cycle < limit) step(1);
    if (count_restore_done != 1) fail("restore then read: no restore_done");
    if (restore_ops.size() != 2 * DieCount) begin
      fail($sformatf("restore then read: %0d restore operations", restore_ops.size()));
    end
    restored = '{default: -1};
    foreach (op_log_kind[i]) begin
      if (op_log_kind[i] == OpRestore) restored[op_log_die[i]] = op_log_cycle[i];
    end
    for (int d = 0; d < DieCount; d++) begin
      r[d] = new_request(d, 1, 0, 0);
      reqs[r[d]].start.mode = cell_mode_e'(d % 2);
      reqs[r[d]].start.level_mask = (d % 2 == 0) ? ModeLevels'(1) : ModeLevels'(7);
      start_request(r[d]);
    end
    for (int d = 0; d < DieCount; d++) begin
      wait_done(r[d]);
      check_policy(r[d], $sformatf("restore then read on die %0d", d));
      if (restored[d] < 0) fail($sformatf("restore then read: die %0d not restored", d));
      if (die_invalidated[d] > restored[d]) begin
        fail($sformatf("restore then read: die %0d cache invalidated after its restore", d));
      end
      foreach (op_log_kind[i]) begin
        if (op_log_kind[i] == OpPoll && op_log_die[i] == d && op_log_cycle[i] > restored[d] &&
            op_log_cycle[i] < reqs[r[d]].first_read_cycle) begin
          fail($sformatf("restore then read: die %0d polled again before its read", d));
        end
      end
    end
    wait_idle();
  endtask

  task automatic case_random();
    int r;
    int list[$];
    int outcomes[16];
    int first_cycle;
    reset_all();
    outcomes = '{default: 0};
    first_cycle = cycle;
    credit_grants = 3;
    op_ready_random = 1;
    regs_cfg.retry_steps = 6'd7;
    regs_cfg.verdict_timeout = 24'd0;
    for (int n = 0; n < 120; n++) begin
      int hard_limit;
      bit soft_enable;
      hard_limit = random_range(0, 4);
      soft_enable = (hard_limit == 0) || (random_range(0, 1) == 1);
      r = new_request(
          random_range(
              0, 3
          ),
          hard_limit,
          soft_enable,
          random_range(
              -1, hard_limit + 1
          ),
          random_range(
              0, 6
          ),
          random_range(
              0, 7
          ) == 0,
          random_range(
              0, 15)
      );
      reqs[r].verdict_delay = random_range(1, 60);
      list.push_back(r);
      start_request(r);
      step(random_range(0, 30));
    end
    foreach (list[i]) wait_done(list[i]);
    foreach (list[i]) begin
      check_policy(list[i], $sformatf("random %0d", i));
      outcomes[reqs[list[i]].result.status]++;
    end
    $display("random: %0d requests, %0d OK, %0d UNCORRECTABLE, %0d SOFT_RANGE, %0d cycles",
             list.size(), outcomes[RrsOk], outcomes[RrsUncorrectable], outcomes[RrsSoftRange],
             cycle - first_cycle);
    wait_idle();
  endtask

  task automatic run_cases();
    string names[$];
    names = '{
        "hard",
        "retry",
        "soft",
        "range",
        "order",
        "parallel",
        "buffers",
        "credits",
        "soft_cut",
        "late_report",
        "timeout_edge",
        "delivery_end",
        "verdict_abort",
        "reset",
        "late",
        "stray",
        "poll_error",
        "abort_start",
        "die_timeout",
        "status_fail",
        "abort",
        "abort_idle",
        "restore",
        "restore_read",
        "random",
        "random_abort",
        "flush_known",
        "cut_timeout"
    };
    foreach (names[i]) begin
      if (case_name != "" && case_name != names[i]) continue;
      if (trace) $display("case %s", names[i]);
      case (names[i])
        "hard":          case_hard_pass();
        "retry":         case_retry_wrap();
        "soft":          case_soft();
        "range":         case_soft_range();
        "order":         case_one_die_order();
        "parallel":      case_parallel();
        "buffers":       case_buffers();
        "credits":       case_credits();
        "soft_cut":      case_soft_cut();
        "late_report":   case_late_report();
        "timeout_edge":  case_timeout_edge();
        "delivery_end":  case_delivery_end();
        "verdict_abort": case_verdict_abort();
        "reset":         case_reset();
        "late":          case_late_verdict();
        "stray":         case_stray();
        "poll_error":    case_poll_error();
        "abort_start":   case_abort_start();
        "die_timeout":   case_die_timeout();
        "flush_known":   case_flush_known();
        "cut_timeout":   case_cut_timeout();
        "status_fail":   case_status_fail();
        "abort":         for (int phase = 0; phase < 6; phase++) case_abort(phase);
        "abort_idle":    case_abort_idle();
        "restore":       case_restore();
        "restore_read":  case_restore_read();
        "random_abort":  case_random_abort();
        "random":        case_random();
        default:         fail($sformatf("no case %s", names[i]));
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    seed = Seed;
    void'($urandom(seed));
    errors = 0;
    req_count = 0;
    cycle = 0;
    for (int c = 0; c < CtxCount; c++) ctx_req[c] = -1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    run_cases();
    if (errors == 0) begin
      $display("PASS rrs-sched");
    end else begin
      $display("FAIL rrs-sched: %0d errors", errors);
    end
    $finish;
  end

endmodule
