// =============================================================================
// tb_rrs_levels.sv
// Unit testbench of the level unit
// =============================================================================

module tb_rrs_levels;

  import ryg_pkg::*;
  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h7e4e_1503;
  localparam int CycleLimit = 600_000;
  localparam int WaitLimit = 2_000;
  localparam int RandomOps = 6000;
  localparam int FirstJobLimit = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                              clk = 1'b0;
  logic                                              rst_n = 1'b0;

  rrs_cfg_t                                          regs_cfg;
  level_entry_t    [LevelEntries-1:0]                regs_level_table;
  rrs_mode_entry_t [   ModeCount-1:0]                regs_mode_table;
  logic            [   GroupBits-1:0]                levels_regs_group;
  logic            [    StepBits-1:0]                levels_regs_step;
  logic            [  ModeLevels-1:0][LevelBits-1:0] regs_levels_tracked;
  logic            [  ModeLevels-1:0][LevelBits-1:0] regs_levels_retry;
  logic                                              sched_levels_op_valid;
  logic                                              levels_sched_op_ready;
  rrs_op_t                                           sched_levels_op;
  logic            [    DieCount-1:0]                sched_levels_invalidate;
  logic                                              cmd_data_flush;
  logic                                              levels_cmd_job_valid;
  logic                                              cmd_levels_job_ready;
  rrs_job_t                                          levels_cmd_job;

  always #5 clk = ~clk;

  ryg_rrs_levels u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cfg               (regs_cfg),
      .regs_level_table       (regs_level_table),
      .regs_mode_table        (regs_mode_table),
      .levels_regs_group      (levels_regs_group),
      .levels_regs_step       (levels_regs_step),
      .regs_levels_tracked    (regs_levels_tracked),
      .regs_levels_retry      (regs_levels_retry),
      .sched_levels_op_valid  (sched_levels_op_valid),
      .levels_sched_op_ready  (levels_sched_op_ready),
      .sched_levels_op        (sched_levels_op),
      .sched_levels_invalidate(sched_levels_invalidate),
      .cmd_data_flush         (cmd_data_flush),
      .levels_cmd_job_valid   (levels_cmd_job_valid),
      .cmd_levels_job_ready   (cmd_levels_job_ready),
      .levels_cmd_job         (levels_cmd_job)
  );

  // ---------------------------------------------------------------------------
  // Random numbers, xorshift with a fixed seed
  // ---------------------------------------------------------------------------
  int unsigned rng_state = Seed;

  function automatic int unsigned rand_word();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_below(int limit);
    return (limit <= 1) ? 0 : int'(rand_word() % $unsigned(limit));
  endfunction

  function automatic bit rand_percent(int percent);
    return rand_below(100) < percent;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + rand_below(high - low + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Register unit stand-in: tracked and retry tables with a registered read
  // ---------------------------------------------------------------------------
  int tracked[GroupCount][ModeLevels];
  int retry[RetryStepsMax][ModeLevels];

  always @(posedge clk) begin
    for (int level = 0; level < ModeLevels; level++) begin
      regs_levels_tracked[level] <= LevelBits'(tracked[levels_regs_group][level]);
      regs_levels_retry[level]   <= LevelBits'(retry[levels_regs_step][level]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference of offsets, cache and jobs
  // ---------------------------------------------------------------------------
  typedef int offsets_t[ModeLevels];

  function automatic int mode_count(int mode);
    case (mode)
      0: return 1;
      1: return 3;
      2: return 7;
      default: return 15;
    endcase
  endfunction

  function automatic int mode_base(int mode);
    case (mode)
      0: return 0;
      1: return 1;
      2: return 4;
      default: return 11;
    endcase
  endfunction

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int entry_min(int entry);
    return int'($signed(regs_level_table[entry].min_offset));
  endfunction

  function automatic int entry_max(int entry);
    return int'($signed(regs_level_table[entry].max_offset));
  endfunction

  function automatic int entry_change(int entry);
    return int'(regs_level_table[entry].change_start);
  endfunction

  // Offsets of the specification, exact integer arithmetic
  function automatic offsets_t reference_offsets(rrs_op_t op);
    offsets_t result;
    int mode;
    int entry;
    int sum;
    int step;
    int shift;
    int low;
    int high;
    mode  = int'(op.mode);
    step  = int'(op.soft_step);
    shift = (int'(op.soft_index) - 3) * step;
    for (int level = 0; level < ModeLevels; level++) begin
      result[level] = 0;
      if (level < mode_count(mode) && op.kind == OpRead) begin
        entry = mode_base(mode) + level;
        low   = entry_min(entry);
        high  = entry_max(entry);
        sum   = tracked[op.group][level] + retry[op.step][level];
        if (!op.soft_read) begin
          result[level] = clamp(sum, low, high);
        end else if (high - low >= 6 * step) begin
          result[level] = clamp(sum, low + 3 * step, high - 3 * step) + shift;
        end else begin
          result[level] = clamp(sum + shift, low, high);
        end
      end
    end
    return result;
  endfunction

  bit cache_valid [DieCount][LevelEntries];
  int cache_offset[DieCount][LevelEntries];

  typedef struct {
    rrs_job_kind_e kind;
    bit            skip;
    bit            last;
    int            start;
    int            named;
    bit            check_offsets;
  } job_expect_t;

  rrs_op_t     current_op;
  offsets_t    current_offsets;
  job_expect_t job_queue       [$];

  // Jobs of one operation from the cache state at its acceptance
  task automatic build_jobs(rrs_op_t op);
    offsets_t offsets;
    int mode;
    int die;
    int entry;
    bit needed[ModeLevels];
    bit taken[ModeLevels];
    job_expect_t job;
    job_queue.delete();
    offsets = reference_offsets(op);
    current_op = op;
    current_offsets = offsets;
    mode = int'(op.mode);
    die = int'(op.die);
    job = '{kind: JobLevel, skip: 0, last: 0, start: 0, named: 0, check_offsets: 1};
    if (op.kind == OpPoll || op.kind == OpDataOut) begin
      job.kind = (op.kind == OpPoll) ? JobPoll : JobDataOut;
      job.start = (op.kind == OpPoll) ? int'(regs_cfg.poll_start) :
          int'(regs_mode_table[op.mode].dout_start);
      job.last = 1;
      job.check_offsets = 0;
      job_queue.push_back(job);
      return;
    end
    for (int level = 0; level < ModeLevels; level++) begin
      needed[level] = 0;
      taken[level]  = 0;
      if (level < mode_count(mode)) begin
        entry = mode_base(mode) + level;
        if (op.kind == OpRestore) begin
          needed[level] = !cache_valid[die][entry] || (cache_offset[die][entry] != 0);
        end else if (op.level_mask[level]) begin
          needed[level] = !cache_valid[die][entry] || (cache_offset[die][entry] != offsets[level]);
        end
      end
    end
    for (int level = 0; level < ModeLevels; level++) begin
      if (needed[level] && !taken[level]) begin
        job.kind  = JobLevel;
        job.start = entry_change(mode_base(mode) + level);
        job.named = level;
        for (int other = level - 1; other >= 0; other--) begin
          if (entry_change(mode_base(mode) + other) == job.start) job.named = other;
        end
        for (int other = level; other < mode_count(mode); other++) begin
          if (entry_change(mode_base(mode) + other) == job.start) taken[other] = 1;
        end
        job_queue.push_back(job);
      end
    end
    if (op.kind == OpRead) begin
      job.kind  = JobRead;
      job.start = int'(regs_mode_table[op.mode].read_start);
      job.named = 0;
      job.last  = 1;
      job_queue.push_back(job);
    end else if (job_queue.size() == 0) begin
      job.skip  = 1;
      job.last  = 1;
      job.start = 0;
      job.named = 0;
      job_queue.push_back(job);
    end else begin
      job_queue[job_queue.size()-1].last = 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int       cycle = 0;
  int       cycles_since_reset = 0;
  bit       op_open = 0;
  int       op_cycle = 0;
  bit       first_seen = 0;
  int       first_latency_max = 0;
  bit       expect_next = 0;
  bit       prev_stall = 0;
  rrs_job_t prev_job;
  int       ops_done = 0;
  int       jobs_seen = 0;
  int       level_jobs_seen = 0;
  int       skip_jobs_seen = 0;
  int       read_only_seen = 0;
  int       level_jobs_of_op = 0;
  int       flushes_seen = 0;
  bit       trace = 0;

  initial trace = $test$plusargs("trace");

  task automatic fail(string message);
    $display("FAIL rrs-levels cycle %0d: %s", cycle, message);
    $fatal(1, message);
  endtask

  always @(negedge rst_n) begin
    for (int die = 0; die < DieCount; die++) begin
      for (int entry = 0; entry < LevelEntries; entry++) begin
        cache_valid[die][entry]  = 0;
        cache_offset[die][entry] = 0;
      end
    end
    job_queue.delete();
    op_open            = 0;
    expect_next        = 0;
    prev_stall         = 0;
    cycles_since_reset = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) fail("testbench cycle limit reached");
    if (!rst_n) begin
      if (levels_sched_op_ready || levels_cmd_job_valid) fail("output active in reset");
    end else begin
      check_cycle();
      cycles_since_reset++;
    end
  end

  function automatic string job_text(rrs_job_t job);
    return $sformatf(
        "kind %0d skip %0d last %0d start %0d named %0d",
        job.kind,
        job.skip,
        job.last,
        job.start,
        job.named_level
    );
  endfunction

  task automatic check_job(rrs_job_t job);
    job_expect_t item;
    if (job_queue.size() == 0) fail($sformatf("unexpected job: %s", job_text(job)));
    item = job_queue.pop_front();
    if (trace) $display("%0d job %s", cycle, job_text(job));
    if ((job.kind != item.kind) || (job.skip != item.skip) || (job.last != item.last) ||
        (int'(job.start) != item.start) || (int'(job.named_level) != item.named))
      fail($sformatf(
           "job %s, expected kind %0d skip %0d last %0d start %0d named %0d",
           job_text(
               job
           ),
           item.kind,
           item.skip,
           item.last,
           item.start,
           item.named
           ));
    if ((job.op != current_op.kind) || (job.ctx != current_op.ctx) || (job.die != current_op.die) ||
        (job.row != current_op.row) || (job.column != current_op.column) ||
        (job.beats != current_op.beats) || (job.mode != current_op.mode) ||
        (job.dout_kind != current_op.dout_kind) || (job.soft_index != current_op.soft_index) ||
        (job.buffer != current_op.buffer) || (job.tag != current_op.tag) ||
        (job.llr_table != current_op.llr_table))
      fail("job fields differ from its operation");
    if (item.check_offsets) begin
      for (int level = 0; level < ModeLevels; level++) begin
        if (int'($signed(job.offsets[level])) != current_offsets[level])
          fail($sformatf(
               "level %0d offset %0d, expected %0d",
               level,
               $signed(
                   job.offsets[level]
               ),
               current_offsets[level]
               ));
      end
    end
  endtask

  task automatic check_cycle();
    bit op_fire;
    bit job_fire;
    int mode;
    int die;
    op_fire  = sched_levels_op_valid && levels_sched_op_ready;
    job_fire = levels_cmd_job_valid && cmd_levels_job_ready && !cmd_data_flush;

    // Ready and job presence
    if ((cycles_since_reset > 0) && (levels_sched_op_ready != (!op_open && !cmd_data_flush)))
      fail($sformatf(
           "operation ready %0d with an operation open %0d", levels_sched_op_ready, op_open));
    if (levels_cmd_job_valid && !op_open) fail("job without an operation");
    if (expect_next && !levels_cmd_job_valid && !cmd_data_flush)
      fail("bubble between jobs of one operation");
    if (prev_stall && !cmd_data_flush && (!levels_cmd_job_valid || (levels_cmd_job != prev_job)))
      fail("job changed while stalled");

    // First job latency
    if (op_open && !first_seen) begin
      if (levels_cmd_job_valid) begin
        first_seen = 1;
        if (cycle - op_cycle > first_latency_max) first_latency_max = cycle - op_cycle;
      end else if (cycle - op_cycle >= FirstJobLimit) begin
        fail("first job later than four cycles");
      end
    end

    // Jobs
    expect_next = 0;
    if (job_fire) begin
      check_job(levels_cmd_job);
      jobs_seen++;
      if (levels_cmd_job.kind == JobLevel && !levels_cmd_job.skip) begin
        level_jobs_seen++;
        level_jobs_of_op++;
        mode = int'(current_op.mode);
        die  = int'(current_op.die);
        for (int level = 0; level < mode_count(mode); level++) begin
          if (entry_change(mode_base(mode) + level) == int'(levels_cmd_job.start)) begin
            cache_valid[die][mode_base(mode)+level]  = 1;
            cache_offset[die][mode_base(mode)+level] = current_offsets[level];
          end
        end
      end
      if (levels_cmd_job.skip) skip_jobs_seen++;
      if (levels_cmd_job.kind == JobRead && level_jobs_of_op == 0) read_only_seen++;
      if (levels_cmd_job.last) begin
        op_open = 0;
        ops_done++;
        if (job_queue.size() != 0) fail("operation ended with jobs left");
      end else begin
        expect_next = 1;
      end
    end

    // Invalidation wins over the update above
    for (int die_index = 0; die_index < DieCount; die_index++) begin
      if (sched_levels_invalidate[die_index]) begin
        for (int entry = 0; entry < LevelEntries; entry++) cache_valid[die_index][entry] = 0;
      end
    end

    // Flush drops the operation
    if (cmd_data_flush) begin
      if (op_open) flushes_seen++;
      op_open     = 0;
      expect_next = 0;
      job_queue.delete();
    end

    // Operation
    if (op_fire) begin
      if (op_open) fail("operation accepted while one is open");
      build_jobs(sched_levels_op);
      op_open          = 1;
      op_cycle         = cycle;
      first_seen       = 0;
      level_jobs_of_op = 0;
      if (trace)
        $display(
            "%0d op kind %0d die %0d jobs %0d",
            cycle,
            sched_levels_op.kind,
            sched_levels_op.die,
            job_queue.size()
        );
    end

    prev_stall = levels_cmd_job_valid && !cmd_levels_job_ready && !cmd_data_flush;
    prev_job   = levels_cmd_job;
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  int ready_percent = 100;
  bit ready_forced = 0;

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic settle();
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // Walker stand-in, never ready in a flush cycle. It runs after the test
  // sequence in each cycle, so it sees the settings made for that cycle.
  initial begin
    cmd_levels_job_ready = 1'b0;
    forever begin
      @(posedge clk);
      #2;
      cmd_levels_job_ready = !cmd_data_flush && (ready_forced || rand_percent(ready_percent));
    end
  end

  task automatic send_op(rrs_op_t op);
    int waited;
    sched_levels_op_valid = 1'b1;
    sched_levels_op       = op;
    settle();
    waited = 0;
    while (!levels_sched_op_ready) begin
      step();
      if (++waited > WaitLimit) fail("operation never accepted");
    end
    step();
    sched_levels_op_valid = 1'b0;
  endtask

  task automatic wait_op_done();
    int waited;
    waited = 0;
    while (op_open) begin
      step();
      if (++waited > WaitLimit) fail("operation never finished");
    end
  endtask

  task automatic run_op(rrs_op_t op);
    send_op(op);
    wait_op_done();
  endtask

  task automatic flush_pulse();
    cmd_data_flush = 1'b1;
    step();
    cmd_data_flush = 1'b0;
  endtask

  task automatic invalidate(int die);
    sched_levels_invalidate = DieCount'(1) << die;
    step();
    sched_levels_invalidate = '0;
  endtask

  task automatic expect_true(bit condition, string message);
    if (!condition) fail(message);
  endtask

  function automatic rrs_op_t make_op(rrs_op_kind_e kind, int die, int mode, int mask, int group,
                                      int step);
    rrs_op_t op;
    op.kind       = kind;
    op.ctx        = CtxBits'(rand_word());
    op.die        = DieBits'(die);
    op.row        = RowBits'(rand_word());
    op.column     = ColumnBits'(rand_word());
    op.beats      = CwBeatBits'(rand_word());
    op.mode       = cell_mode_e'(mode);
    op.level_mask = ModeLevels'(mask);
    op.group      = GroupBits'(group);
    op.step       = StepBits'(step);
    op.soft_read  = 1'b0;
    op.soft_index = '0;
    op.soft_step  = '0;
    op.dout_kind  = rrs_dout_kind_e'(rand_below(5));
    op.buffer     = 1'(rand_word());
    op.tag        = TagBits'(rand_word());
    op.llr_table  = LlrTableBits'(rand_word());
    return op;
  endfunction

  function automatic rrs_op_t make_soft(int die, int mode, int mask, int group, int step, int index,
                                        int soft_step);
    rrs_op_t op;
    op            = make_op(OpRead, die, mode, mask, group, step);
    op.soft_read  = 1'b1;
    op.soft_index = SoftIndexBits'(index);
    op.soft_step  = SoftStepBits'(soft_step);
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  task automatic set_entry(int entry, int change_start, int low, int high);
    regs_level_table[entry].change_start = TemplateIndexBits'(change_start);
    regs_level_table[entry].min_offset   = LevelBits'(low);
    regs_level_table[entry].max_offset   = LevelBits'(high);
  endtask

  // One template per level, wide ranges
  task automatic load_plain_tables();
    regs_cfg            = '0;
    regs_cfg.poll_start = 7'd100;
    regs_level_table    = '0;
    for (int entry = 0; entry < LevelEntries; entry++) begin
      set_entry(entry, 2 + entry, -128, 127);
      regs_level_table[entry].read_start = TemplateIndexBits'(90);
    end
    for (int mode = 0; mode < ModeCount; mode++) begin
      regs_mode_table[mode].read_start = TemplateIndexBits'(40 + mode);
      regs_mode_table[mode].dout_start = TemplateIndexBits'(60 + mode);
    end
    for (int group = 0; group < GroupCount; group++) begin
      for (int level = 0; level < ModeLevels; level++) tracked[group][level] = 0;
    end
    for (int step = 0; step < RetryStepsMax; step++) begin
      for (int level = 0; level < ModeLevels; level++) retry[step][level] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_direct_ops();
    run_op(make_op(OpPoll, 2, 3, 0, 0, 0));
    run_op(make_op(OpDataOut, 1, 2, 'h7F, 0, 0));
    run_op(make_op(OpDataOut, 3, 0, 1, 0, 0));
    regs_cfg.poll_start = 7'd127;
    run_op(make_op(OpPoll, 0, 1, 0, 0, 0));
  endtask

  task automatic test_hard_clamps();
    // TLC with narrow and wide limits, and sums past eight bits
    set_entry(4 + 0, 10, -20, 20);
    set_entry(4 + 1, 11, -128, 127);
    set_entry(4 + 2, 12, -128, 127);
    set_entry(4 + 3, 13, 0, 0);
    set_entry(4 + 4, 14, -5, 90);
    set_entry(4 + 5, 15, -128, -100);
    set_entry(4 + 6, 16, 100, 127);
    tracked[3] = '{-128, 127, -128, 5, 60, 0, 127, 0, 0, 0, 0, 0, 0, 0, 0};
    retry[7] = '{-128, 127, 127, -5, 60, 0, -128, 0, 0, 0, 0, 0, 0, 0, 0};
    retry[8] = '{127, -128, -1, 127, -128, 127, 127, 0, 0, 0, 0, 0, 0, 0, 0};
    tracked[4] = '{127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127};
    retry[9] = '{127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127, 127};
    tracked[5] = '{
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128
    };
    retry[10] = '{
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128,
        -128
    };
    run_op(make_op(OpRead, 0, 2, 'h7F, 3, 7));
    run_op(make_op(OpRead, 0, 2, 'h7F, 3, 8));
    run_op(make_op(OpRead, 1, 2, 'h55, 4, 9));
    run_op(make_op(OpRead, 1, 2, 'h7F, 5, 10));
    run_op(make_op(OpRead, 2, 3, 'h7FFF, 4, 9));
    run_op(make_op(OpRead, 2, 3, 'h7FFF, 5, 10));
    run_op(make_op(OpRead, 3, 1, 'h7, 4, 10));
    run_op(make_op(OpRead, 3, 0, 'h1, 5, 9));
  endtask

  task automatic test_soft_offsets();
    // Step 10 on TLC: level 0 centred, level 1 clamped at the top, level 2
    // at the bottom, level 3 exactly six steps wide, level 4 one code short
    // and outside the mask, levels 5 and 6 at the signed limits
    set_entry(4 + 0, 20, -100, 100);
    set_entry(4 + 1, 21, -100, 50);
    set_entry(4 + 2, 22, -40, 100);
    set_entry(4 + 3, 23, -30, 30);
    set_entry(4 + 4, 23, -30, 29);
    set_entry(4 + 5, 25, -128, 127);
    set_entry(4 + 6, 26, -128, 127);
    tracked[6] = '{5, 40, -30, 7, 12, 127, -128, 0, 0, 0, 0, 0, 0, 0, 0};
    retry[11]  = '{-2, 20, -20, -9, 30, 127, -128, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int index = 0; index < SoftReads; index++) begin
      run_op(make_soft(0, 2, 'h6F, 6, 11, index, 10));
    end
    // Largest step, every level narrower than six steps
    for (int index = 0; index < SoftReads; index++) begin
      run_op(make_soft(1, 2, 'h7F, 6, 11, index, 255));
    end
    // QLC with a step of 1 and sums at both ends
    for (int index = 0; index < SoftReads; index++) begin
      run_op(make_soft(2, 3, 'h7FFF, 4, 9, index, 1));
      run_op(make_soft(2, 3, 'h7FFF, 5, 10, index, 21));
    end
  endtask

  task automatic test_cache_skip();
    int mark;
    load_plain_tables();
    tracked[1] = '{3, -4, 5, -6, 7, -8, 9, 0, 0, 0, 0, 0, 0, 0, 0};
    run_op(make_op(OpRead, 2, 2, 'h7F, 1, 0));
    expect_true(level_jobs_of_op == 7, "first read wrote fewer than seven levels");
    mark = read_only_seen;
    run_op(make_op(OpRead, 2, 2, 'h7F, 1, 0));
    expect_true(read_only_seen == mark + 1, "second read at the same offsets wrote levels");
    // Another die, and a level that moves
    run_op(make_op(OpRead, 3, 2, 'h7F, 1, 0));
    expect_true(level_jobs_of_op == 7, "other die reused the cache");
    retry[2][4] = 1;
    run_op(make_op(OpRead, 2, 2, 'h7F, 1, 2));
    expect_true(level_jobs_of_op == 1, "one moved level, not one job");
    run_op(make_op(OpRead, 2, 2, 'h7F, 1, 2));
    expect_true(level_jobs_of_op == 0, "cache not used");
  endtask

  task automatic test_shared_templates();
    // TLC levels 0, 2 and 4 in one feature, 1 and 5 in another, 3 and 6 alone
    load_plain_tables();
    set_entry(4 + 0, 30, -128, 127);
    set_entry(4 + 1, 31, -128, 127);
    set_entry(4 + 2, 30, -128, 127);
    set_entry(4 + 3, 33, -128, 127);
    set_entry(4 + 4, 30, -128, 127);
    set_entry(4 + 5, 31, -128, 127);
    set_entry(4 + 6, 36, -128, 127);
    tracked[2] = '{10, 20, 30, 40, 50, 60, 70, 0, 0, 0, 0, 0, 0, 0, 0};
    run_op(make_op(OpRead, 1, 2, 'h7F, 2, 0));
    expect_true(level_jobs_of_op == 4, "four templates for seven levels");
    // Masked levels 2 and 5 only: the templates name their lowest levels, and
    // levels 0, 1, 4 are written with their own offsets by the same templates
    invalidate(1);
    run_op(make_op(OpRead, 1, 2, 'h24, 2, 0));
    expect_true(level_jobs_of_op == 2, "two templates for levels 2 and 5");
    run_op(make_op(OpRead, 1, 2, 'h7F, 2, 0));
    expect_true(level_jobs_of_op == 2, "levels 3 and 6 left to write");
    // QLC vendor with every level in one feature
    for (int level = 0; level < ModeLevels; level++) set_entry(11 + level, 50, -128, 127);
    run_op(make_op(OpRead, 0, 3, 'h4100, 2, 0));
    expect_true(level_jobs_of_op == 1, "one template for every QLC level");
    run_op(make_op(OpRead, 0, 3, 'h7FFF, 2, 0));
    expect_true(level_jobs_of_op == 0, "shared template wrote unmasked levels in the cache");
  endtask

  task automatic test_invalidate_update();
    load_plain_tables();
    tracked[0] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    run_op(make_op(OpRead, 0, 1, 'h7, 0, 0));
    run_op(make_op(OpRead, 1, 1, 'h7, 0, 0));
    // Invalidate die 0 in the cycle its second level job transfers
    ready_percent = 0;
    invalidate(0);
    run_op_stalled(make_op(OpRead, 0, 1, 'h7, 0, 0));
    expect_true(level_jobs_of_op == 3, "write after invalidation");
    // The first two levels stay invalid, the third was written after
    ready_percent = 100;
    run_op(make_op(OpRead, 0, 1, 'h7, 0, 0));
    expect_true(level_jobs_of_op == 2, "invalidation lost to the update");
    run_op(make_op(OpRead, 1, 1, 'h7, 0, 0));
    expect_true(level_jobs_of_op == 0, "invalidation reached another die");
  endtask

  // Drives the walker by hand: the second level job meets an invalidation
  task automatic run_op_stalled(rrs_op_t op);
    int waited;
    send_op(op);
    waited = 0;
    while (!levels_cmd_job_valid) begin
      step();
      if (++waited > 10) fail("no job");
    end
    ready_forced = 1;
    step();
    sched_levels_invalidate = DieCount'(1) << op.die;
    step();
    sched_levels_invalidate = '0;
    ready_forced = 0;
    ready_percent = 100;
    wait_op_done();
  endtask

  task automatic test_restore();
    int mark;
    load_plain_tables();
    // Unknown cache: every level written with offset 0
    run_op(make_op(OpRestore, 0, 2, 0, 0, 0));
    expect_true(level_jobs_of_op == 7, "restore of an unknown die");
    // Nothing to do: one skip job
    mark = skip_jobs_seen;
    run_op(make_op(OpRestore, 0, 2, 0, 0, 0));
    expect_true(skip_jobs_seen == mark + 1, "restore with nothing to write");
    // Two levels moved by a read, both in one feature
    set_entry(4 + 2, 70, -128, 127);
    set_entry(4 + 5, 70, -128, 127);
    tracked[9] = '{0, 0, 4, 0, 0, -4, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    run_op(make_op(OpRead, 0, 2, 'h24, 9, 0));
    run_op(make_op(OpRestore, 0, 2, 0, 0, 0));
    expect_true(level_jobs_of_op == 1, "restore of two levels in one feature");
    run_op(make_op(OpRestore, 0, 2, 0, 0, 0));
    expect_true(level_jobs_of_op == 0, "restore repeated");
    // Restore of QLC leaves TLC entries alone
    run_op(make_op(OpRestore, 0, 3, 0, 0, 0));
    expect_true(level_jobs_of_op == 15, "restore of QLC");
    run_op(make_op(OpRestore, 0, 2, 0, 0, 0));
    expect_true(level_jobs_of_op == 0, "QLC restore touched TLC");
  endtask

  // Restore of an unknown die's SLC and MLC levels, then its first read at
  // offset 0: the cache decides, and no level changes
  task automatic test_restore_read();
    int mark;
    load_plain_tables();
    for (int die = 0; die < DieCount; die++) begin
      invalidate(die);
      run_op(make_op(OpRestore, die, 0, 0, 0, 0));
      expect_true(level_jobs_of_op == 1, "restore of SLC");
      run_op(make_op(OpRestore, die, 1, 0, 0, 0));
      expect_true(level_jobs_of_op == 3, "restore of MLC");
      mark = read_only_seen;
      run_op(make_op(OpRead, die, die % 2, (die % 2 == 0) ? 'h1 : 'h7, die, die));
      expect_true(level_jobs_of_op == 0, "first read after the restore changed a level");
      expect_true(read_only_seen == mark + 1, "first read after the restore not read alone");
    end
  endtask

  task automatic test_flush();
    int waited;
    load_plain_tables();
    tracked[0] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    // Flush before the first job, in each cycle of the pipeline
    for (int delay = 0; delay < 5; delay++) begin
      send_op(make_op(OpRead, 0, 3, 'h7FFF, 0, 0));
      wait_cycles(delay);
      flush_pulse();
      wait_cycles(3);
      expect_true(!levels_cmd_job_valid && !op_open, "job after flush");
    end
    // Flush after two level jobs: those two levels are cached, no others
    invalidate(1);
    ready_percent = 0;
    send_op(make_op(OpRead, 1, 2, 'h7F, 0, 0));
    waited = 0;
    while (!levels_cmd_job_valid) begin
      step();
      if (++waited > 10) fail("no job");
    end
    ready_forced = 1;
    wait_cycles(2);
    ready_forced = 0;
    flush_pulse();
    wait_cycles(5);
    expect_true(!levels_cmd_job_valid && !op_open, "job after flush");
    ready_percent = 100;
    run_op(make_op(OpRead, 1, 2, 'h7F, 0, 0));
    expect_true(level_jobs_of_op == 5, "levels written before the flush not cached");
    // Poll right after a flush
    send_op(make_op(OpPoll, 1, 2, 0, 0, 0));
    flush_pulse();
    run_op(make_op(OpPoll, 1, 2, 0, 0, 0));
  endtask

  task automatic random_tables();
    int template_count;
    template_count = 1 + rand_below(20);
    for (int entry = 0; entry < LevelEntries; entry++) begin
      int low;
      int high;
      if (rand_percent(30)) begin
        low  = -128;
        high = 127;
      end else begin
        low  = rand_range(-128, 127);
        high = rand_range(low, 127);
      end
      set_entry(entry, 1 + rand_below(template_count), low, high);
    end
    for (int group = 0; group < GroupCount; group++) begin
      for (int level = 0; level < ModeLevels; level++) begin
        tracked[group][level] = rand_percent(10) ? (rand_percent(50) ? -128 : 127) :
            rand_range(-128, 127);
      end
    end
    for (int step = 0; step < RetryStepsMax; step++) begin
      for (int level = 0; level < ModeLevels; level++) begin
        retry[step][level] = rand_percent(10) ? (rand_percent(50) ? -128 : 127) :
            rand_range(-30, 30);
      end
    end
  endtask

  task automatic test_random();
    int sent;
    sent = 0;
    random_tables();
    while (sent < RandomOps) begin
      rrs_op_t op;
      int kind;
      int mode;
      kind = rand_below(10);
      mode = rand_below(ModeCount);
      ready_percent = (sent % 500 < 250) ? 100 : 60;
      if (rand_percent(1)) random_tables();
      if (kind < 6) begin
        op = make_op(
            OpRead,
            rand_below(
                DieCount
            ),
            mode,
            rand_word() | 1,
            rand_below(
                4
            ),
            rand_below(
                RetryStepsMax)
        );
        if (rand_percent(40)) begin
          op.soft_read  = 1'b1;
          op.soft_index = SoftIndexBits'(rand_below(SoftReads));
          op.soft_step  = SoftStepBits'(rand_percent(80) ? 1 + rand_below(30) : rand_below(256));
        end
      end else if (kind < 7) begin
        op = make_op(OpRestore, rand_below(DieCount), mode, 0, 0, 0);
      end else if (kind < 9) begin
        op = make_op(OpPoll, rand_below(DieCount), mode, 0, 0, 0);
      end else begin
        op = make_op(OpDataOut, rand_below(DieCount), mode, 0, 0, 0);
      end
      if (rand_percent(3)) invalidate(rand_below(DieCount));
      send_op(op);
      if (rand_percent(4)) begin
        wait_cycles(rand_below(8));
        flush_pulse();
        if (rand_percent(50)) invalidate(int'(op.die));
      end
      wait_op_done();
      sent++;
    end
    ready_percent = 100;
  endtask

  task automatic test_reset_in_traffic();
    load_plain_tables();
    tracked[0] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    run_op(make_op(OpRead, 0, 3, 'h7FFF, 0, 0));
    ready_percent = 50;
    send_op(make_op(OpRead, 1, 3, 'h7FFF, 0, 0));
    wait_cycles(5);
    expect_true(op_open, "operation not in progress at reset");
    // The operation is held through reset and taken in the first cycle
    // that ready allows, with every cache entry unknown
    sched_levels_op_valid = 1'b1;
    sched_levels_op = make_op(OpRead, 0, 3, 'h7FFF, 0, 0);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    settle();
    expect_true(!levels_sched_op_ready, "ready right after reset");
    step();
    expect_true(levels_sched_op_ready, "not ready in the first cycle after reset");
    step();
    sched_levels_op_valid = 1'b0;
    ready_percent = 100;
    wait_op_done();
    expect_true(level_jobs_of_op == 15, "cache survived the reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    sched_levels_op_valid   = 1'b0;
    sched_levels_op         = '0;
    sched_levels_invalidate = '0;
    cmd_data_flush          = 1'b0;
    load_plain_tables();
    repeat (3) step();
    rst_n = 1'b1;
    step();

    test_direct_ops();
    test_hard_clamps();
    test_soft_offsets();
    test_cache_skip();
    test_shared_templates();
    test_invalidate_update();
    test_restore();
    test_restore_read();
    test_flush();
    test_random();
    test_reset_in_traffic();
    wait_cycles(10);

    $display("ops %0d, jobs %0d, level jobs %0d, skips %0d, read only %0d, flushes %0d", ops_done,
             jobs_seen, level_jobs_seen, skip_jobs_seen, read_only_seen, flushes_seen);
    $display("first job latency at most %0d cycles", first_latency_max);
    $display("PASS rrs-levels");
    $finish;
  end

endmodule
