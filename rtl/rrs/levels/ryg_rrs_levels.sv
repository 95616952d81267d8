// =============================================================================
// ryg_rrs_levels.sv
// Read offsets, per-die level cache and template jobs
// =============================================================================

module ryg_rrs_levels
  import ryg_pkg::LevelBits;
  import ryg_pkg::LevelEntries;
  import ryg_pkg::ModeCount;
  import ryg_pkg::TemplateIndexBits;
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

    // Configuration and tables
    // Only POLL_START and the offset limits and change templates are used here
    // verilator lint_off UNUSEDSIGNAL
    input rrs_cfg_t                           regs_cfg,
    input level_entry_t    [LevelEntries-1:0] regs_level_table,
    input rrs_mode_entry_t [   ModeCount-1:0] regs_mode_table,
    // verilator lint_on UNUSEDSIGNAL

    // Tracked and retry offsets
    output logic [ GroupBits-1:0]                levels_regs_group,
    output logic [  StepBits-1:0]                levels_regs_step,
    input  logic [ModeLevels-1:0][LevelBits-1:0] regs_levels_tracked,
    input  logic [ModeLevels-1:0][LevelBits-1:0] regs_levels_retry,

    // Scheduler
    input  logic                   sched_levels_op_valid,
    output logic                   levels_sched_op_ready,
    input  rrs_op_t                sched_levels_op,
    input  logic    [DieCount-1:0] sched_levels_invalidate,

    // Command walker
    input  logic     cmd_data_flush,
    output logic     levels_cmd_job_valid,
    input  logic     cmd_levels_job_ready,
    output rrs_job_t levels_cmd_job
);

  // ---------------------------------------------------------------------------
  // Types and functions
  // ---------------------------------------------------------------------------
  // Level-table base and level count of the cell modes

  typedef logic signed [OffsetSumBits-1:0] sum_t;
  typedef logic [ModeLevels-1:0] level_set_t;

  function automatic sum_t clamp(input sum_t value, input sum_t low, input sum_t high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Operation
  logic                                                                         run_q;
  logic                                                                         busy_q;
  logic                                                                         op_fire;
  logic                                                                         op_direct;
  // Group, step and soft step are used only as the operation transfers
  // verilator lint_off UNUSEDSIGNAL
  rrs_op_t                                                                      op_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                                         op_read;
  logic                                                                         op_restore;
  level_set_t                                                                   op_levels;
  logic          [ TemplateIndexBits-1:0]                                       read_start_q;

  // Level table of the mode
  level_entry_t  [        ModeLevels-1:0]                                       entry_s0;
  sum_t                                                                         step_s0;
  sum_t                                                                         three_steps_s0;
  sum_t                                                                         shift_s0;
  sum_t          [        ModeLevels-1:0]                                       level_min_q;
  sum_t          [        ModeLevels-1:0]                                       level_max_q;
  logic          [        ModeLevels-1:0][TemplateIndexBits-1:0]                level_change_q;
  sum_t                                                                         three_steps_q;
  sum_t                                                                         shift_q;

  // Offset pipeline
  logic                                                                         calc_s1_q;
  logic                                                                         calc_s2_q;
  logic                                                                         calc_s3_q;
  sum_t          [        ModeLevels-1:0]                                       sum_s1;
  sum_t          [        ModeLevels-1:0]                                       low_s1;
  sum_t          [        ModeLevels-1:0]                                       high_s1;
  level_set_t    [        ModeLevels-1:0]                                       share_s1;
  sum_t          [        ModeLevels-1:0]                                       sum_s2_q;
  sum_t          [        ModeLevels-1:0]                                       low_s2_q;
  sum_t          [        ModeLevels-1:0]                                       high_s2_q;
  level_set_t    [        ModeLevels-1:0]                                       share_q;
  sum_t          [        ModeLevels-1:0]                                       offset_s2;
  logic          [        ModeLevels-1:0][        LevelBits-1:0]                offsets_q;

  // Cache
  logic          [          DieCount-1:0][     LevelEntries-1:0]                cache_valid_q;
  logic          [          DieCount-1:0][     LevelEntries-1:0][LevelBits-1:0] cache_offset_q;
  logic          [        ModeLevels-1:0]                                       cache_sel_valid;
  logic          [        ModeLevels-1:0][        LevelBits-1:0]                cache_sel_offset;
  level_set_t                                                                   needed_s3;
  logic          [      LevelEntries-1:0]                                       update_entry;
  logic          [      LevelEntries-1:0][        LevelBits-1:0]                update_offset;

  // Jobs
  logic                                                                         job_valid_q;
  rrs_job_kind_e                                                                job_kind_q;
  logic                                                                         job_skip_q;
  logic                                                                         job_last_q;
  logic          [ TemplateIndexBits-1:0]                                       job_start_q;
  logic          [     ModeLevelBits-1:0]                                       job_named_q;
  level_set_t                                                                   job_cover_q;
  level_set_t                                                                   pending_q;
  logic                                                                         read_due_q;
  logic                                                                         job_fire;
  logic                                                                         job_next;
  level_set_t                                                                   next_source;
  logic                                                                         next_read;
  logic          [     ModeLevelBits-1:0]                                       next_named;
  logic          [     ModeLevelBits-1:0]                                       next_owner;
  level_set_t    [(1<<ModeLevelBits)-1:0]                                       share_padded;
  logic          [(1<<ModeLevelBits)-1:0][TemplateIndexBits-1:0]                change_padded;
  level_set_t                                                                   next_rest;
  rrs_job_kind_e                                                                next_kind;
  logic                                                                         next_skip;
  logic                                                                         next_last;
  logic          [ TemplateIndexBits-1:0]                                       next_start;
  level_set_t                                                                   next_cover;

  // ---------------------------------------------------------------------------
  // Operation
  // ---------------------------------------------------------------------------
  assign levels_sched_op_ready = run_q && !busy_q && !cmd_data_flush;
  assign op_fire = sched_levels_op_valid && levels_sched_op_ready;
  assign op_direct = (sched_levels_op.kind == OpPoll) || (sched_levels_op.kind == OpDataOut);
  assign op_read = (op_q.kind == OpRead);
  assign op_restore = (op_q.kind == OpRestore);
  assign op_levels = mode_levels(op_q.mode);

  // The register unit answers in the cycle after the operation transfers
  assign levels_regs_group = sched_levels_op.group;
  assign levels_regs_step = sched_levels_op.step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (cmd_data_flush) begin
      busy_q <= 1'b0;
    end else if (op_fire) begin
      busy_q <= 1'b1;
    end else if (job_fire && job_last_q) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q         <= '0;
      read_start_q <= '0;
    end else if (op_fire) begin
      op_q         <= sched_levels_op;
      read_start_q <= regs_mode_table[sched_levels_op.mode].read_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Level table of the mode
  // ---------------------------------------------------------------------------
  always_comb begin
    entry_s0 = '0;
    case (sched_levels_op.mode)
      ModeSlc: entry_s0[0] = regs_level_table[0];
      ModeMlc: begin
        for (int level = 0; level < MlcLevels; level++) begin
          entry_s0[level] = regs_level_table[MlcBase+level];
        end
      end
      ModeTlc: begin
        for (int level = 0; level < TlcLevels; level++) begin
          entry_s0[level] = regs_level_table[TlcBase+level];
        end
      end
      default: begin
        for (int level = 0; level < ModeLevels; level++) begin
          entry_s0[level] = regs_level_table[QlcBase+level];
        end
      end
    endcase
  end

  // Soft shift (k - 3) s, built from s and 2s
  assign step_s0 = sum_t'({1'b0, sched_levels_op.soft_step});
  assign three_steps_s0 = step_s0 + (step_s0 <<< 1);

  always_comb begin
    case (sched_levels_op.soft_index)
      3'd0:    shift_s0 = -three_steps_s0;
      3'd1:    shift_s0 = -(step_s0 <<< 1);
      3'd2:    shift_s0 = -step_s0;
      3'd4:    shift_s0 = step_s0;
      3'd5:    shift_s0 = step_s0 <<< 1;
      3'd6:    shift_s0 = three_steps_s0;
      default: shift_s0 = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_min_q    <= '0;
      level_max_q    <= '0;
      level_change_q <= '0;
      three_steps_q  <= '0;
      shift_q        <= '0;
    end else if (op_fire) begin
      for (int level = 0; level < ModeLevels; level++) begin
        level_min_q[level]    <= sum_t'($signed(entry_s0[level].min_offset));
        level_max_q[level]    <= sum_t'($signed(entry_s0[level].max_offset));
        level_change_q[level] <= entry_s0[level].change_start;
      end
      three_steps_q <= three_steps_s0;
      shift_q       <= shift_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Offset pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_s1_q <= 1'b0;
      calc_s2_q <= 1'b0;
      calc_s3_q <= 1'b0;
    end else if (cmd_data_flush) begin
      calc_s1_q <= 1'b0;
      calc_s2_q <= 1'b0;
      calc_s3_q <= 1'b0;
    end else begin
      calc_s1_q <= op_fire && !op_direct;
      calc_s2_q <= calc_s1_q;
      calc_s3_q <= calc_s2_q;
    end
  end

  // Sums, soft centre limits and shared templates
  always_comb begin
    for (int level = 0; level < ModeLevels; level++) begin
      sum_s1[level] = sum_t'($signed(regs_levels_tracked[level])) +
          sum_t'($signed(regs_levels_retry[level]));
      low_s1[level] = level_min_q[level] + three_steps_q;
      high_s1[level] = level_max_q[level] - three_steps_q;
      for (int other = 0; other < ModeLevels; other++) begin
        share_s1[level][other] = op_levels[level] && op_levels[other] &&
            (level_change_q[level] == level_change_q[other]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s2_q  <= '0;
      low_s2_q  <= '0;
      high_s2_q <= '0;
      share_q   <= '0;
    end else if (calc_s1_q) begin
      sum_s2_q  <= sum_s1;
      low_s2_q  <= low_s1;
      high_s2_q <= high_s1;
      share_q   <= share_s1;
    end
  end

  // Clamps and soft offsets
  // A level narrower than six soft steps has no valid centre, so its offset is
  // the plain sum clamped to its limits.
  always_comb begin
    for (int level = 0; level < ModeLevels; level++) begin
      if (op_restore || !op_levels[level]) begin
        offset_s2[level] = '0;
      end else if (!op_q.soft_read) begin
        offset_s2[level] = clamp(sum_s2_q[level], level_min_q[level], level_max_q[level]);
      end else if (high_s2_q[level] >= low_s2_q[level]) begin
        offset_s2[level] = clamp(sum_s2_q[level], low_s2_q[level], high_s2_q[level]) + shift_q;
      end else begin
        offset_s2[level] = clamp(sum_s2_q[level] + shift_q, level_min_q[level], level_max_q[level]);
      end
    end
  end

  // Direct operations carry zero offsets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offsets_q <= '0;
    end else if (op_fire) begin
      offsets_q <= '0;
    end else if (calc_s2_q) begin
      for (int level = 0; level < ModeLevels; level++) begin
        offsets_q[level] <= offset_s2[level][LevelBits-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cache compare
  // ---------------------------------------------------------------------------
  always_comb begin
    cache_sel_valid  = '0;
    cache_sel_offset = '0;
    for (int level = 0; level < ModeLevels; level++) begin
      for (int entry = 0; entry < LevelEntries; entry++) begin
        if (op_levels[level] && (entry == mode_base(op_q.mode) + level)) begin
          cache_sel_valid[level]  = cache_valid_q[op_q.die][entry];
          cache_sel_offset[level] = cache_offset_q[op_q.die][entry];
        end
      end
    end
  end

  // An invalidation in the compare cycle counts as already done
  always_comb begin
    for (int level = 0; level < ModeLevels; level++) begin
      needed_s3[level] = op_levels[level] && (op_restore || op_q.level_mask[level]) &&
          (!cache_sel_valid[level] || sched_levels_invalidate[op_q.die] ||
           (cache_sel_offset[level] != offsets_q[level]));
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  // A flush ends the operation, so a job shown in the flush cycle is not taken
  assign job_fire = job_valid_q && cmd_levels_job_ready && !cmd_data_flush;
  assign job_next = calc_s3_q || (job_fire && !job_last_q);
  assign next_source = calc_s3_q ? needed_s3 : pending_q;
  assign next_read = calc_s3_q ? op_read : read_due_q;

  // Lowest level left, and the levels that share its template
  always_comb begin
    next_named = '0;
    for (int level = ModeLevels - 1; level >= 0; level--) begin
      if (next_source[level]) begin
        next_named = ModeLevelBits'(level);
      end
    end
  end

  // Both tables are padded to a power of two, so every index is in range
  always_comb begin
    share_padded                  = '0;
    share_padded[ModeLevels-1:0]  = share_q;
    change_padded                 = '0;
    change_padded[ModeLevels-1:0] = level_change_q;
  end

  assign next_cover = share_padded[next_named];
  assign next_rest  = next_source & ~next_cover;

  // The template's DIN_OFFSET names the lowest level that points at it,
  // needed or not, so that its byte always carries that level's offset.
  always_comb begin
    next_owner = '0;
    for (int level = ModeLevels - 1; level >= 0; level--) begin
      if (next_cover[level]) begin
        next_owner = ModeLevelBits'(level);
      end
    end
  end

  always_comb begin
    if (next_source != '0) begin
      next_kind  = JobLevel;
      next_skip  = 1'b0;
      next_last  = !next_read && (next_rest == '0);
      next_start = change_padded[next_named];
    end else if (next_read) begin
      next_kind  = JobRead;
      next_skip  = 1'b0;
      next_last  = 1'b1;
      next_start = read_start_q;
    end else begin
      next_kind  = JobLevel;
      next_skip  = 1'b1;
      next_last  = 1'b1;
      next_start = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (cmd_data_flush) begin
      job_valid_q <= 1'b0;
    end else if ((op_fire && op_direct) || job_next) begin
      job_valid_q <= 1'b1;
    end else if (job_fire) begin
      job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_kind_q  <= JobLevel;
      job_skip_q  <= 1'b0;
      job_last_q  <= 1'b0;
      job_start_q <= '0;
      job_named_q <= '0;
      job_cover_q <= '0;
    end else if (op_fire && op_direct) begin
      job_kind_q <= (sched_levels_op.kind == OpPoll) ? JobPoll : JobDataOut;
      job_skip_q <= 1'b0;
      job_last_q <= 1'b1;
      job_start_q <= (sched_levels_op.kind == OpPoll) ? regs_cfg.poll_start :
          regs_mode_table[sched_levels_op.mode].dout_start;
      job_named_q <= '0;
      job_cover_q <= '0;
    end else if (job_next) begin
      job_kind_q  <= next_kind;
      job_skip_q  <= next_skip;
      job_last_q  <= next_last;
      job_start_q <= next_start;
      job_named_q <= (next_kind == JobLevel && !next_skip) ? next_owner : '0;
      job_cover_q <= (next_kind == JobLevel && !next_skip) ? next_cover : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= '0;
      read_due_q <= 1'b0;
    end else if (cmd_data_flush) begin
      pending_q  <= '0;
      read_due_q <= 1'b0;
    end else if (job_next) begin
      pending_q  <= next_rest;
      read_due_q <= next_read && (next_source != '0);
    end
  end

  always_comb begin
    levels_cmd_job.op          = op_q.kind;
    levels_cmd_job.kind        = job_kind_q;
    levels_cmd_job.skip        = job_skip_q;
    levels_cmd_job.last        = job_last_q;
    levels_cmd_job.start       = job_start_q;
    levels_cmd_job.ctx         = op_q.ctx;
    levels_cmd_job.die         = op_q.die;
    levels_cmd_job.row         = op_q.row;
    levels_cmd_job.column      = op_q.column;
    levels_cmd_job.beats       = op_q.beats;
    levels_cmd_job.mode        = op_q.mode;
    levels_cmd_job.named_level = job_named_q;
    levels_cmd_job.offsets     = offsets_q;
    levels_cmd_job.dout_kind   = op_q.dout_kind;
    levels_cmd_job.soft_index  = op_q.soft_index;
    levels_cmd_job.buffer      = op_q.buffer;
    levels_cmd_job.tag         = op_q.tag;
    levels_cmd_job.llr_table   = op_q.llr_table;
  end

  assign levels_cmd_job_valid = job_valid_q;

  // ---------------------------------------------------------------------------
  // Level cache
  // ---------------------------------------------------------------------------
  always_comb begin
    update_entry  = '0;
    update_offset = '0;
    for (int level = 0; level < ModeLevels; level++) begin
      for (int entry = 0; entry < LevelEntries; entry++) begin
        if (job_cover_q[level] && (entry == mode_base(op_q.mode) + level)) begin
          update_entry[entry]  = job_fire;
          update_offset[entry] = offsets_q[level];
        end
      end
    end
  end

  // Invalidation wins over an update of the same die
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_valid_q  <= '0;
      cache_offset_q <= '0;
    end else begin
      for (int die = 0; die < DieCount; die++) begin
        for (int entry = 0; entry < LevelEntries; entry++) begin
          if (sched_levels_invalidate[die]) begin
            cache_valid_q[die][entry] <= 1'b0;
          end else if (update_entry[entry] && (op_q.die == DieBits'(die))) begin
            cache_valid_q[die][entry] <= 1'b1;
          end
          if (update_entry[entry] && (op_q.die == DieBits'(die))) begin
            cache_offset_q[die][entry] <= update_offset[entry];
          end
        end
      end
    end
  end

endmodule
