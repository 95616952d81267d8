// =============================================================================
// ryg_rrs_intake.sv
// Request check, context free list and completions
// =============================================================================

module ryg_rrs_intake
  import ryg_pkg::LevelBits;
  import ryg_pkg::LevelEntries;
  import ryg_pkg::SoftStepBits;
  import ryg_pkg::cell_mode_e;
  import ryg_pkg::ModeSlc;
  import ryg_pkg::ModeMlc;
  import ryg_pkg::ModeTlc;
  import ryg_pkg::level_entry_t;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic     req_valid,
    output logic     req_ready,
    input  rrs_req_t req_desc,

    // Completions
    output logic      cmp_valid,
    input  logic      cmp_ready,
    output rrs_cmpl_t cmp_entry,

    // Configuration and tables
    // Only DIE_LAST, RETRY_STEPS, the offset limits and the soft steps are used here
    // verilator lint_off UNUSEDSIGNAL
    input rrs_cfg_t                                         regs_cfg,
    input level_entry_t   [ LevelEntries-1:0]               regs_level_table,
    input rrs_page_type_t [PageTypeCount-1:0]               regs_page_types,
    input logic           [   GroupCount-1:0][StepBits-1:0] regs_history,
    input rrs_llr_cfg_t   [LlrTableCount-1:0]               regs_llr_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Scheduler
    input  logic                           sched_intake_hold,
    output logic                           intake_sched_start_valid,
    output rrs_start_t                     intake_sched_start,
    input  logic            [CtxCount-1:0] sched_intake_done,
    input  rrs_ctx_result_t [CtxCount-1:0] sched_intake_result,

    // Events
    output rrs_events_t intake_regs_events
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Level-table base and level count of the cell modes

  localparam int unsigned RangeBits = LevelBits + 4;
  localparam logic [CwBeatBits-1:0] BeatsLimit = CwBeatBits'(CwBeatsMax);
  localparam logic [StepCountBits-1:0] StepsLimit = StepCountBits'(RetryStepsMax);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Free list
  logic            [    CtxCount-1:0] busy_q;
  logic                               req_fire;
  logic            [     CtxBits-1:0] alloc_ctx;
  logic            [    CtxCount-1:0] alloc_mask;
  logic            [    CtxCount-1:0] free_mask;

  // Check, stage 0
  rrs_page_type_t                     check_page;
  logic            [    StepBits-1:0] check_history;
  logic            [    StepBits-1:0] check_history_step;
  logic            [SoftStepBits-1:0] check_soft_step;
  logic signed     [   RangeBits-1:0] check_six_steps;
  logic signed     [   RangeBits-1:0] check_range        [LevelEntries];
  logic            [LevelEntries-1:0] check_range_ok;
  logic                               check_bad_die;
  logic                               check_bad_beats;
  logic                               check_no_level;
  logic                               check_bad_steps;
  logic                               check_no_attempt;
  logic                               check_no_step;
  logic                               check_invalid;

  // Check, stage 1
  logic                               valid_s1_q;
  logic            [     CtxBits-1:0] ctx_s1_q;
  // The page type is replaced by its entry at acceptance
  // verilator lint_off UNUSEDSIGNAL
  rrs_req_t                           desc_s1_q;
  // verilator lint_on UNUSEDSIGNAL
  rrs_page_type_t                     page_s1_q;
  logic            [    StepBits-1:0] history_step_s1_q;
  logic            [SoftStepBits-1:0] soft_step_s1_q;
  logic            [LevelEntries-1:0] range_ok_s1_q;
  logic                               invalid_s1_q;
  logic            [  ModeLevels-1:0] level_mask_s1;
  logic            [  ModeLevels-1:0] level_narrow_s1;
  logic                               soft_range_fail_s1;
  rrs_start_t                         start_s1;
  logic                               post_invalid;

  // Start pulse
  logic                               start_valid_q;
  rrs_start_t                         start_q;

  // Posted completions
  logic            [    CtxCount-1:0] posted_q;
  logic            [    CtxCount-1:0] post_mask;
  logic            [  ReqTagBits-1:0] tag_q              [    CtxCount];
  rrs_ctx_result_t [    CtxCount-1:0] result_q;
  logic            [     CtxBits-1:0] rr_q;
  logic                               pick_any;
  logic            [     CtxBits-1:0] pick_ctx;
  logic            [    CtxCount-1:0] pick_mask;

  // Completion output
  logic                               out_valid_q;
  logic            [     CtxBits-1:0] out_ctx_q;
  rrs_cmpl_t                          out_entry_q;
  logic                               out_load;
  logic                               cmp_fire;
  logic            [    CtxCount-1:0] release_mask;

  // Events
  rrs_events_t                        events_d;
  rrs_events_t                        events_q;

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  assign free_mask = ~busy_q;
  // The synchronized reset is a flop, so ready can rise in the first cycle
  // after reset and a waiting request is taken at once
  assign req_ready = rst_n && (free_mask != '0) && !sched_intake_hold;
  assign req_fire  = req_valid && req_ready;

  // Lowest free context
  always_comb begin
    alloc_ctx = '0;
    for (int ctx = CtxCount - 1; ctx >= 0; ctx--) begin
      if (free_mask[ctx]) begin
        alloc_ctx = CtxBits'(ctx);
      end
    end
  end

  assign alloc_mask   = req_fire ? (CtxCount'(1) << alloc_ctx) : '0;
  assign cmp_fire     = out_valid_q && cmp_ready;
  assign release_mask = cmp_fire ? (CtxCount'(1) << out_ctx_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (req_fire || cmp_fire) begin
      busy_q <= (busy_q | alloc_mask) & ~release_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor check, stage 0
  // ---------------------------------------------------------------------------
  // Every table value is taken in the acceptance cycle, because a locked write
  // that meets the request takes effect at the same edge.
  assign check_page = regs_page_types[req_desc.page_type];
  assign check_history = regs_history[req_desc.group];
  assign check_soft_step = regs_llr_cfg[req_desc.llr_table].soft_step;
  assign check_history_step = ({1'b0, check_history} < regs_cfg.retry_steps) ? check_history : '0;
  assign check_six_steps = RangeBits'({check_soft_step, 2'b00}) + RangeBits'({check_soft_step, 1'b0});

  // Range of every level-table entry against six soft steps
  always_comb begin
    for (int entry = 0; entry < LevelEntries; entry++) begin
      check_range[entry] = RangeBits'($signed(regs_level_table[entry].max_offset)) -
          RangeBits'($signed(regs_level_table[entry].min_offset));
      check_range_ok[entry] = (check_range[entry] >= check_six_steps);
    end
  end

  assign check_bad_die = (req_desc.target > regs_cfg.die_last);
  assign check_bad_beats = (req_desc.beats == '0) || (req_desc.beats > BeatsLimit);
  assign check_no_level = (check_page.level_mask & mode_levels(check_page.mode)) == '0;
  assign check_bad_steps = ((regs_cfg.retry_steps == '0) || (regs_cfg.retry_steps > StepsLimit)) &&
      (req_desc.hard_limit != '0);
  assign check_no_attempt = (req_desc.hard_limit == '0) && !req_desc.soft_enable;
  assign check_no_step = req_desc.soft_enable && (check_soft_step == '0);
  assign check_invalid = check_bad_die || check_bad_beats || check_no_level || check_bad_steps ||
      check_no_attempt || check_no_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= req_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_s1_q          <= '0;
      desc_s1_q         <= '0;
      page_s1_q         <= '0;
      history_step_s1_q <= '0;
      soft_step_s1_q    <= '0;
      range_ok_s1_q     <= '0;
      invalid_s1_q      <= 1'b0;
    end else if (req_fire) begin
      ctx_s1_q          <= alloc_ctx;
      desc_s1_q         <= req_desc;
      page_s1_q         <= check_page;
      history_step_s1_q <= check_history_step;
      soft_step_s1_q    <= check_soft_step;
      range_ok_s1_q     <= check_range_ok;
      invalid_s1_q      <= check_invalid;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor check, stage 1
  // ---------------------------------------------------------------------------
  assign level_mask_s1 = page_s1_q.level_mask & mode_levels(page_s1_q.mode);

  always_comb begin
    level_narrow_s1 = '0;
    for (int level = 0; level < ModeLevels; level++) begin
      for (int entry = 0; entry < LevelEntries; entry++) begin
        if (entry == mode_base(page_s1_q.mode) + level) begin
          level_narrow_s1[level] = !range_ok_s1_q[entry];
        end
      end
    end
  end

  assign soft_range_fail_s1 = desc_s1_q.soft_enable && ((level_mask_s1 & level_narrow_s1) != '0);

  always_comb begin
    start_s1.soft_range_fail = soft_range_fail_s1;
    start_s1.soft_step       = soft_step_s1_q;
    start_s1.history_step    = history_step_s1_q;
    start_s1.soft_enable     = desc_s1_q.soft_enable;
    start_s1.hard_limit      = desc_s1_q.hard_limit;
    start_s1.llr_table       = desc_s1_q.llr_table;
    start_s1.group           = desc_s1_q.group;
    start_s1.mode            = page_s1_q.mode;
    start_s1.level_mask      = level_mask_s1;
    start_s1.beats           = desc_s1_q.beats;
    start_s1.column          = desc_s1_q.column;
    start_s1.row             = desc_s1_q.row;
    start_s1.die             = desc_s1_q.target;
    start_s1.ctx             = ctx_s1_q;
  end

  assign post_invalid = valid_s1_q && invalid_s1_q;

  // ---------------------------------------------------------------------------
  // Start pulse
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= valid_s1_q && !invalid_s1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (valid_s1_q) begin
      start_q <= start_s1;
    end
  end

  assign intake_sched_start_valid = start_valid_q;
  assign intake_sched_start       = start_q;

  // ---------------------------------------------------------------------------
  // Posted completions
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < CtxCount; ctx++) begin
        tag_q[ctx] <= '0;
      end
    end else if (valid_s1_q) begin
      tag_q[ctx_s1_q] <= desc_s1_q.tag;
    end
  end

  always_comb begin
    post_mask = sched_intake_done;
    if (post_invalid) begin
      post_mask[ctx_s1_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CtxCount; ctx++) begin
        if (sched_intake_done[ctx]) begin
          result_q[ctx] <= sched_intake_result[ctx];
        end
      end
      if (post_invalid) begin
        result_q[ctx_s1_q].info         <= '0;
        result_q[ctx_s1_q].soft_started <= 1'b0;
        result_q[ctx_s1_q].step         <= history_step_s1_q;
        result_q[ctx_s1_q].attempts     <= '0;
        result_q[ctx_s1_q].status       <= RrsInvalid;
      end
    end
  end

  // Round robin from the context after the last one presented
  always_comb begin
    pick_any = 1'b0;
    pick_ctx = rr_q;
    for (int offset = CtxCount - 1; offset >= 0; offset--) begin
      if (posted_q[CtxBits'(rr_q+CtxBits'(offset))]) begin
        pick_any = 1'b1;
        pick_ctx = CtxBits'(rr_q + CtxBits'(offset));
      end
    end
  end

  assign out_load  = pick_any && (!out_valid_q || cmp_fire);
  assign pick_mask = out_load ? (CtxCount'(1) << pick_ctx) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q <= '0;
    end else if ((post_mask != '0) || out_load) begin
      posted_q <= (posted_q | post_mask) & ~pick_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (out_load) begin
      rr_q <= pick_ctx + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion output
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (cmp_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ctx_q   <= '0;
      out_entry_q <= '0;
    end else if (out_load) begin
      out_ctx_q                <= pick_ctx;
      out_entry_q.info         <= result_q[pick_ctx].info;
      out_entry_q.soft_started <= result_q[pick_ctx].soft_started;
      out_entry_q.step         <= result_q[pick_ctx].step;
      out_entry_q.attempts     <= result_q[pick_ctx].attempts;
      out_entry_q.status       <= result_q[pick_ctx].status;
      out_entry_q.tag          <= tag_q[pick_ctx];
    end
  end

  assign cmp_valid = out_valid_q;
  assign cmp_entry = out_entry_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    events_d           = '0;
    events_d.accepted  = req_fire;
    events_d.completed = cmp_fire;
    events_d.invalid   = post_invalid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign intake_regs_events = events_q;

endmodule
