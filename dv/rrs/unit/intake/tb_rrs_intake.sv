// =============================================================================
// tb_rrs_intake.sv
// Unit testbench of the request intake
// =============================================================================

module tb_rrs_intake;

  import ryg_pkg::*;
  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h1a7a_6e01;
  localparam int CycleLimit = 400_000;
  localparam int WaitLimit = 2_000;
  localparam int RandomRequests = 4000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                              clk = 1'b0;
  logic                                              rst_n = 1'b0;

  logic                                              req_valid;
  logic                                              req_ready;
  rrs_req_t                                          req_desc;
  logic                                              cmp_valid;
  logic                                              cmp_ready;
  rrs_cmpl_t                                         cmp_entry;
  rrs_cfg_t                                          regs_cfg;
  level_entry_t    [ LevelEntries-1:0]               regs_level_table;
  rrs_page_type_t  [PageTypeCount-1:0]               regs_page_types;
  logic            [   GroupCount-1:0][StepBits-1:0] regs_history;
  rrs_llr_cfg_t    [LlrTableCount-1:0]               regs_llr_cfg;
  logic                                              sched_intake_hold;
  logic                                              intake_sched_start_valid;
  rrs_start_t                                        intake_sched_start;
  logic            [     CtxCount-1:0]               sched_intake_done;
  rrs_ctx_result_t [     CtxCount-1:0]               sched_intake_result;
  rrs_events_t                                       intake_regs_events;

  always #5 clk = ~clk;

  ryg_rrs_intake u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .req_valid               (req_valid),
      .req_ready               (req_ready),
      .req_desc                (req_desc),
      .cmp_valid               (cmp_valid),
      .cmp_ready               (cmp_ready),
      .cmp_entry               (cmp_entry),
      .regs_cfg                (regs_cfg),
      .regs_level_table        (regs_level_table),
      .regs_page_types         (regs_page_types),
      .regs_history            (regs_history),
      .regs_llr_cfg            (regs_llr_cfg),
      .sched_intake_hold       (sched_intake_hold),
      .intake_sched_start_valid(intake_sched_start_valid),
      .intake_sched_start      (intake_sched_start),
      .sched_intake_done       (sched_intake_done),
      .sched_intake_result     (sched_intake_result),
      .intake_regs_events      (intake_regs_events)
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

  // ---------------------------------------------------------------------------
  // Reference of the descriptor check and latched values
  // ---------------------------------------------------------------------------
  typedef struct {
    bit invalid;
    int tag;
    int die;
    int row;
    int column;
    int beats;
    int mode;
    int level_mask;
    int group;
    int llr_table;
    int hard_limit;
    bit soft_enable;
    int history_step;
    int soft_step;
    bit soft_range_fail;
  } expect_t;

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

  function automatic expect_t reference(rrs_req_t desc);
    expect_t item;
    int mode;
    int mask;
    int history;
    int steps;
    int step;
    int entry;
    mode = int'(regs_page_types[desc.page_type].mode);
    mask = int'(regs_page_types[desc.page_type].level_mask) & ((1 << mode_count(mode)) - 1);
    history = int'(regs_history[desc.group]);
    steps = int'(regs_cfg.retry_steps);
    step = int'(regs_llr_cfg[desc.llr_table].soft_step);
    item.tag = int'(desc.tag);
    item.die = int'(desc.target);
    item.row = int'(desc.row);
    item.column = int'(desc.column);
    item.beats = int'(desc.beats);
    item.mode = mode;
    item.level_mask = mask;
    item.group = int'(desc.group);
    item.llr_table = int'(desc.llr_table);
    item.hard_limit = int'(desc.hard_limit);
    item.soft_enable = desc.soft_enable;
    item.history_step = (history < steps) ? history : 0;
    item.soft_step = step;
    item.invalid = (int'(desc.target) > int'(regs_cfg.die_last)) || (item.beats == 0) ||
        (item.beats > 640) || (mask == 0) || (((steps == 0) || (steps > 32)) &&
        (item.hard_limit != 0)) || ((item.hard_limit == 0) && !item.soft_enable) ||
        (item.soft_enable && (step == 0));
    item.soft_range_fail = 0;
    if (item.soft_enable) begin
      for (int level = 0; level < mode_count(mode); level++) begin
        entry = mode_base(mode) + level;
        if (mask[level] && (int'($signed(
                regs_level_table[entry].max_offset
            )) - int'($signed(
                regs_level_table[entry].min_offset
            )) < 6 * step)) begin
          item.soft_range_fail = 1;
        end
      end
    end
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int              cycle = 0;
  int              cycles_since_reset = 0;
  int              in_flight = 0;
  expect_t         start_queue            [       $];
  expect_t         by_tag                 [int];
  rrs_ctx_result_t result_by_tag          [int];
  bit              running                [CtxCount];
  bit              posted                 [CtxCount];
  int              ctx_tag                [CtxCount];
  bit              accept_history         [       2];
  bit              prev_accept;
  bit              prev_cmp_fire;
  bit              prev_cmp_stall;
  rrs_cmpl_t       prev_cmp_entry;
  int              accepted_total = 0;
  int              completed_total = 0;
  int              invalid_total = 0;
  int              started_total = 0;
  int              range_fail_total = 0;
  int              multi_post_total = 0;
  bit              trace = 0;

  initial trace = $test$plusargs("trace");

  task automatic fail(string message);
    $display("FAIL rrs-intake cycle %0d: %s", cycle, message);
    $fatal(1, message);
  endtask

  always @(negedge rst_n) begin
    start_queue.delete();
    by_tag.delete();
    result_by_tag.delete();
    for (int ctx = 0; ctx < CtxCount; ctx++) begin
      running[ctx] = 0;
      posted[ctx]  = 0;
    end
    in_flight          = 0;
    accept_history     = '{0, 0};
    prev_accept        = 0;
    prev_cmp_fire      = 0;
    prev_cmp_stall     = 0;
    cycles_since_reset = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) fail("testbench cycle limit reached");
    if (!rst_n) begin
      if (req_ready || cmp_valid || intake_sched_start_valid || (intake_regs_events != '0))
        fail("output active in reset");
    end else begin
      check_cycle();
      cycles_since_reset++;
    end
  end

  task automatic check_cycle();
    bit req_fire;
    bit cmp_fire;
    bit ready_expected;
    expect_t item;
    expect_t accepted;
    expect_t started;
    rrs_cmpl_t entry;
    req_fire = req_valid && req_ready;
    cmp_fire = cmp_valid && cmp_ready;

    // Ready
    ready_expected = (in_flight < CtxCount) && !sched_intake_hold;
    if (req_ready != ready_expected)
      fail($sformatf(
           "ready %0d with %0d in flight, hold %0d", req_ready, in_flight, sched_intake_hold));

    // Completion stability
    if (prev_cmp_stall && (!cmp_valid || (cmp_entry != prev_cmp_entry)))
      fail("completion changed while stalled");

    // Events
    if (intake_regs_events.accepted != prev_accept) fail("accepted event out of step");
    if (intake_regs_events.completed != prev_cmp_fire) fail("completed event out of step");
    if (intake_regs_events.invalid != accept_history[1]) fail("invalid event out of step");
    accepted = '{default: 0};
    begin
      rrs_events_t others;
      others           = intake_regs_events;
      others.accepted  = 1'b0;
      others.completed = 1'b0;
      others.invalid   = 1'b0;
      if (others != '0) fail("event other than accepted, completed or invalid");
    end

    // Acceptance
    if (req_fire) begin
      accepted = reference(req_desc);
      if (trace) $display("%0d accept tag %0d invalid %0d", cycle, accepted.tag, accepted.invalid);
      if (by_tag.exists(accepted.tag)) fail("testbench reused a tag in flight");
      by_tag[accepted.tag] = accepted;
      if (!accepted.invalid) start_queue.push_back(accepted);
      accepted_total++;
      if (accepted.invalid) invalid_total++;
      if (!accepted.invalid && accepted.soft_range_fail) range_fail_total++;
    end

    // Start pulse
    if (intake_sched_start_valid) begin
      if (start_queue.size() == 0) fail("start without a valid request");
      started = start_queue.pop_front();
      if (running[intake_sched_start.ctx] || posted[intake_sched_start.ctx])
        fail("start on a context in use");
      if ((int'(intake_sched_start.die) != started.die) ||
          (int'(intake_sched_start.row) != started.row) ||
          (int'(intake_sched_start.column) != started.column) ||
          (int'(intake_sched_start.beats) != started.beats) ||
          (int'(intake_sched_start.mode) != started.mode) ||
          (int'(intake_sched_start.level_mask) != started.level_mask) ||
          (int'(intake_sched_start.group) != started.group) ||
          (int'(intake_sched_start.llr_table) != started.llr_table) ||
          (int'(intake_sched_start.hard_limit) != started.hard_limit) ||
          (intake_sched_start.soft_enable != started.soft_enable))
        fail($sformatf("start fields differ for tag %0d", started.tag));
      if (int'(intake_sched_start.history_step) != started.history_step)
        fail($sformatf(
             "history step %0d, expected %0d", intake_sched_start.history_step, started.history_step
             ));
      if (int'(intake_sched_start.soft_step) != started.soft_step)
        fail($sformatf(
             "soft step %0d, expected %0d", intake_sched_start.soft_step, started.soft_step));
      if (intake_sched_start.soft_range_fail != started.soft_range_fail)
        fail($sformatf(
             "soft range fail %0d, expected %0d for tag %0d",
             intake_sched_start.soft_range_fail,
             started.soft_range_fail,
             started.tag
             ));
      running[intake_sched_start.ctx] = 1;
      ctx_tag[intake_sched_start.ctx] = started.tag;
      started_total++;
    end

    // Posted results
    for (int ctx = 0; ctx < CtxCount; ctx++) begin
      if (sched_intake_done[ctx]) begin
        if (!running[ctx]) fail("testbench posted a context that is not running");
        running[ctx] = 0;
        posted[ctx] = 1;
        result_by_tag[ctx_tag[ctx]] = sched_intake_result[ctx];
      end
    end

    // Completion transfer
    if (cmp_fire) begin
      entry = cmp_entry;
      if (!by_tag.exists(int'(entry.tag)))
        fail($sformatf("completion of unknown tag %0d", entry.tag));
      item = by_tag[int'(entry.tag)];
      if (trace) $display("%0d complete tag %0d status %0d", cycle, item.tag, entry.status);
      if (item.invalid) begin
        if ((entry.status != RrsInvalid) || (entry.attempts != '0) ||
            (int'(entry.step) != item.history_step) || entry.soft_started || (entry.info != '0))
          fail($sformatf(
               "invalid completion of tag %0d: status %0d attempts %0d step %0d",
               item.tag,
               entry.status,
               entry.attempts,
               entry.step
               ));
      end else begin
        if (!result_by_tag.exists(item.tag)) fail("completion with no posted result");
        if ((entry.status != result_by_tag[item.tag].status) ||
            (entry.attempts != result_by_tag[item.tag].attempts) ||
            (entry.step != result_by_tag[item.tag].step) ||
            (entry.soft_started != result_by_tag[item.tag].soft_started) ||
            (entry.info != result_by_tag[item.tag].info))
          fail($sformatf("completion of tag %0d differs from its posted result", item.tag));
        result_by_tag.delete(item.tag);
        for (int ctx = 0; ctx < CtxCount; ctx++) begin
          if (posted[ctx] && (ctx_tag[ctx] == item.tag)) posted[ctx] = 0;
        end
      end
      by_tag.delete(item.tag);
      completed_total++;
    end

    in_flight         = in_flight + int'(req_fire) - int'(cmp_fire);
    accept_history[1] = accept_history[0];
    accept_history[0] = req_fire && accepted.invalid;
    prev_accept       = req_fire;
    prev_cmp_fire     = cmp_fire;
    prev_cmp_stall    = cmp_valid && !cmp_ready;
    prev_cmp_entry    = cmp_entry;
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  int next_tag = 0;
  bit auto_post = 0;
  int post_percent = 20;
  int ready_percent = 100;

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Lets combinational outputs follow inputs changed in the same process
  task automatic settle();
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // Scheduler and host stand-ins, one decision per cycle
  initial begin
    sched_intake_done   = '0;
    sched_intake_result = '0;
    cmp_ready           = 1'b0;
    forever begin
      step();
      cmp_ready = rand_percent(ready_percent);
      if (auto_post) begin
        int count;
        count = 0;
        sched_intake_done = '0;
        for (int ctx = 0; ctx < CtxCount; ctx++) begin
          if (running[ctx] && rand_percent(post_percent)) begin
            sched_intake_done[ctx]   = 1'b1;
            sched_intake_result[ctx] = random_result();
            count++;
          end
        end
        if (count > 1) multi_post_total++;
      end
    end
  end

  function automatic rrs_ctx_result_t random_result();
    rrs_ctx_result_t result;
    int codes[9] = '{0, 2, 3, 4, 5, 6, 7, 8, 9};
    result.status       = rrs_status_e'(codes[rand_below(9)]);
    result.attempts     = AttemptBits'(rand_word());
    result.step         = StepBits'(rand_word());
    result.soft_started = 1'(rand_word());
    result.info         = InfoBits'(rand_word());
    return result;
  endfunction

  function automatic rrs_req_t make_req(int die, int beats, int page_type, int group, int llr_table,
                                        int hard_limit, bit soft_enable);
    rrs_req_t desc;
    desc.tag         = ReqTagBits'(next_tag);
    desc.target      = DieBits'(die);
    desc.row         = RowBits'(rand_word());
    desc.column      = ColumnBits'(rand_word());
    desc.beats       = CwBeatBits'(beats);
    desc.page_type   = PageTypeBits'(page_type);
    desc.group       = GroupBits'(group);
    desc.llr_table   = LlrTableBits'(llr_table);
    desc.hard_limit  = HardLimitBits'(hard_limit);
    desc.soft_enable = soft_enable;
    next_tag         = (next_tag + 1) % 256;
    return desc;
  endfunction

  task automatic send_req(rrs_req_t desc);
    int waited;
    req_valid = 1'b1;
    req_desc  = desc;
    waited    = 0;
    while (!req_ready) begin
      step();
      if (++waited > WaitLimit) fail("request never accepted");
    end
    step();
    req_valid = 1'b0;
    req_desc  = '0;
  endtask

  // Post the running contexts of a mask in one cycle
  task automatic post_mask(logic [CtxCount-1:0] mask);
    for (int ctx = 0; ctx < CtxCount; ctx++) begin
      if (mask[ctx] && !running[ctx]) fail("testbench posts a context that is not running");
      if (mask[ctx]) sched_intake_result[ctx] = random_result();
    end
    if ($countones(mask) > 1) multi_post_total++;
    sched_intake_done = mask;
    step();
    sched_intake_done = '0;
  endtask

  task automatic post_all_running();
    logic [CtxCount-1:0] mask;
    for (int ctx = 0; ctx < CtxCount; ctx++) mask[ctx] = running[ctx];
    if (mask != '0) post_mask(mask);
  endtask

  // Let every posted completion drain
  task automatic drain();
    int waited;
    int saved;
    saved = ready_percent;
    ready_percent = 100;
    waited = 0;
    wait_cycles(3);
    post_all_running();
    while (in_flight != 0) begin
      step();
      post_all_running();
      if (++waited > WaitLimit) fail("completions never drained");
    end
    ready_percent = saved;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  task automatic expect_true(bit condition, string message);
    if (!condition) fail(message);
  endtask

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  function automatic rrs_page_type_t page(int mode, int mask);
    rrs_page_type_t entry;
    entry.mode       = cell_mode_e'(mode);
    entry.level_mask = ModeLevels'(mask);
    return entry;
  endfunction

  task automatic load_tables();
    regs_cfg             = '0;
    regs_cfg.die_last    = 2'd2;
    regs_cfg.retry_steps = 6'd8;
    for (int entry = 0; entry < LevelEntries; entry++) begin
      regs_level_table[entry]            = '0;
      regs_level_table[entry].min_offset = -8'sd100;
      regs_level_table[entry].max_offset = 8'sd100;
    end
    regs_page_types     = '0;
    regs_page_types[0]  = page(0, 'h0001);
    regs_page_types[1]  = page(1, 'h0007);
    regs_page_types[2]  = page(2, 'h007F);
    regs_page_types[3]  = page(3, 'h7FFF);
    regs_page_types[4]  = page(0, 'h0002);
    regs_page_types[5]  = page(1, 'h7FF8);
    regs_page_types[6]  = page(2, 'h0008);
    regs_page_types[7]  = page(3, 'h4000);
    regs_page_types[8]  = page(1, 'h0002);
    regs_page_types[9]  = page(2, 'h0077);
    regs_page_types[10] = page(3, 'h0000);
    for (int group = 0; group < GroupCount; group++) regs_history[group] = StepBits'(group);
    regs_llr_cfg[0].soft_step = 8'd10;
    regs_llr_cfg[0].scale     = 4'd2;
    regs_llr_cfg[1].soft_step = 8'd0;
    regs_llr_cfg[1].scale     = 4'd0;
    regs_llr_cfg[2].soft_step = 8'd33;
    regs_llr_cfg[2].scale     = 4'd1;
    regs_llr_cfg[3].soft_step = 8'd255;
    regs_llr_cfg[3].scale     = 4'd15;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_invalid_cases();
    int mark;
    mark = invalid_total;
    // Die above DIE_LAST, and DIE_LAST itself
    send_req(make_req(3, 8, 0, 0, 0, 2, 0));
    send_req(make_req(2, 8, 0, 0, 0, 2, 0));
    // Beats 0, 641, 1 and 640
    send_req(make_req(0, 0, 1, 0, 0, 2, 0));
    send_req(make_req(0, 641, 1, 0, 0, 2, 0));
    send_req(make_req(0, 1023, 1, 0, 0, 2, 0));
    send_req(make_req(0, 1, 1, 0, 0, 2, 0));
    send_req(make_req(0, 640, 1, 0, 0, 2, 0));
    // Masks with no level of the mode, and masks with one
    send_req(make_req(1, 8, 4, 0, 0, 2, 0));
    send_req(make_req(1, 8, 5, 0, 0, 2, 0));
    send_req(make_req(1, 8, 10, 0, 0, 2, 0));
    send_req(make_req(1, 8, 6, 0, 0, 2, 0));
    send_req(make_req(1, 8, 7, 0, 0, 2, 0));
    send_req(make_req(1, 8, 8, 0, 0, 2, 0));
    // No hard attempt and no soft attempt
    send_req(make_req(0, 8, 0, 0, 0, 0, 0));
    // Soft attempt on a table with soft step 0
    send_req(make_req(0, 8, 0, 0, 1, 2, 1));
    send_req(make_req(0, 8, 0, 0, 1, 2, 0));
    drain();
    // RETRY_STEPS of 0 and above 32 with hard attempts, and with none
    regs_cfg.retry_steps = 6'd0;
    send_req(make_req(0, 8, 0, 3, 0, 1, 0));
    send_req(make_req(0, 8, 0, 3, 0, 0, 1));
    regs_cfg.retry_steps = 6'd33;
    send_req(make_req(0, 8, 0, 3, 0, 1, 1));
    send_req(make_req(0, 8, 0, 3, 0, 0, 1));
    regs_cfg.retry_steps = 6'd32;
    send_req(make_req(0, 8, 0, 3, 0, 63, 1));
    drain();
    regs_cfg.retry_steps = 6'd8;
    expect_true(invalid_total - mark == 11, $sformatf(
                "%0d invalid requests in the directed cases", invalid_total - mark));
  endtask

  task automatic test_history();
    int mark;
    // Steps below, at and above RETRY_STEPS
    regs_cfg.retry_steps = 6'd8;
    send_req(make_req(0, 8, 0, 5, 0, 3, 0));
    send_req(make_req(0, 8, 0, 7, 0, 3, 0));
    send_req(make_req(0, 8, 0, 8, 0, 3, 0));
    send_req(make_req(0, 8, 0, 12, 0, 3, 0));
    regs_cfg.retry_steps = 6'd32;
    regs_history[15] = 5'd31;
    send_req(make_req(0, 8, 0, 15, 0, 3, 0));
    drain();
    // A write after acceptance does not reach the request, and an invalid
    // request reports the wrapped step
    regs_cfg.retry_steps = 6'd8;
    regs_history[4] = 5'd9;
    send_req(make_req(3, 8, 0, 4, 0, 3, 0));
    regs_history[4] = 5'd6;
    send_req(make_req(3, 8, 0, 4, 0, 3, 0));
    req_valid = 1'b1;
    req_desc  = make_req(0, 8, 0, 4, 0, 3, 0);
    while (!req_ready) step();
    step();
    req_valid = 1'b0;
    regs_history[4] = 5'd2;
    mark = started_total;
    wait_cycles(4);
    expect_true(started_total == mark + 1, "request not started");
    drain();
    regs_history[4] = 5'd4;
  endtask

  task automatic set_range(int entry, int low, int high);
    regs_level_table[entry].min_offset = LevelBits'(low);
    regs_level_table[entry].max_offset = LevelBits'(high);
  endtask

  task automatic test_soft_range();
    int mark;
    mark = range_fail_total;
    // TLC level 3 at exactly six steps of 10, then one code short
    set_range(4 + 3, -30, 30);
    send_req(make_req(0, 8, 2, 1, 0, 1, 1));
    set_range(4 + 3, -30, 29);
    send_req(make_req(0, 8, 2, 1, 0, 1, 1));
    // Soft disabled, or the narrow level outside the mask
    send_req(make_req(0, 8, 2, 1, 0, 1, 0));
    send_req(make_req(0, 8, 9, 1, 0, 1, 1));
    send_req(make_req(0, 8, 6, 1, 0, 1, 1));
    drain();
    expect_true(range_fail_total - mark == 2, "soft range cases, TLC");
    set_range(4 + 3, -100, 100);

    // Extreme offsets and the largest step: 6 x 255 exceeds every range
    mark = range_fail_total;
    set_range(11 + 14, -128, 127);
    send_req(make_req(1, 8, 3, 2, 3, 1, 1));
    send_req(make_req(1, 8, 7, 2, 2, 1, 1));
    set_range(11 + 14, 127, -128);
    send_req(make_req(1, 8, 7, 2, 0, 1, 1));
    set_range(11 + 14, -99, 99);
    send_req(make_req(1, 8, 7, 2, 2, 1, 1));
    set_range(11 + 14, -99, 98);
    send_req(make_req(1, 8, 7, 2, 2, 1, 1));
    drain();
    expect_true(range_fail_total - mark == 3, "soft range cases, QLC");
    set_range(11 + 14, -100, 100);

    // SLC and MLC bases, with narrow entries of other modes around them
    mark = range_fail_total;
    set_range(1, -10, 10);
    set_range(4, -10, 10);
    send_req(make_req(2, 8, 0, 0, 0, 1, 1));
    set_range(0, 0, 59);
    send_req(make_req(2, 8, 0, 0, 0, 1, 1));
    set_range(0, -100, 100);
    send_req(make_req(2, 8, 1, 0, 0, 1, 1));
    set_range(1, -100, 100);
    set_range(3, -10, 10);
    send_req(make_req(2, 8, 8, 0, 0, 1, 1));
    send_req(make_req(2, 8, 1, 0, 0, 1, 1));
    set_range(3, -100, 100);
    set_range(4, -100, 100);
    drain();
    expect_true(range_fail_total - mark == 3, "soft range cases, SLC and MLC");
  endtask

  task automatic test_exhaustion();
    int waited;
    for (int index = 0; index < CtxCount; index++) begin
      send_req(make_req(index % 3, 16, index % 4, index, 0, 4, 1));
    end
    wait_cycles(4);
    expect_true(!req_ready, "ready with every context taken");
    req_valid = 1'b1;
    req_desc  = make_req(0, 16, 0, 0, 0, 4, 0);
    wait_cycles(6);
    expect_true(!req_ready, "ready with every context taken, request waiting");
    post_mask(CtxCount'(8'b0000_0100));
    waited = 0;
    while (!req_ready) begin
      step();
      if (++waited > 20) fail("context not freed after its completion");
    end
    step();
    req_valid = 1'b0;
    drain();
  endtask

  task automatic test_backpressure();
    int mark;
    int waited;
    ready_percent = 0;
    for (int index = 0; index < 6; index++) begin
      send_req(make_req(1, 32, 3, index, 0, 2, 0));
    end
    wait_cycles(3);
    mark = completed_total;
    post_mask(CtxCount'(8'b0011_1101));
    post_mask(CtxCount'(8'b0000_0010));
    wait_cycles(20);
    expect_true(completed_total == mark, "completion taken without ready");
    expect_true(cmp_valid, "no completion presented");
    ready_percent = 30;
    waited = 0;
    while (completed_total - mark < 6) begin
      step();
      if (++waited > 500) fail("posted completions not all delivered");
    end
    ready_percent = 100;
    drain();
  endtask

  task automatic test_hold();
    sched_intake_hold = 1'b1;
    req_valid = 1'b1;
    req_desc = make_req(0, 8, 0, 0, 0, 1, 0);
    wait_cycles(10);
    expect_true(accepted_total > 0 && !req_ready, "ready during hold");
    sched_intake_hold = 1'b0;
    settle();
    while (!req_ready) step();
    step();
    req_valid = 1'b0;
    drain();
  endtask

  task automatic test_random();
    int sent;
    auto_post     = 1;
    ready_percent = 70;
    sent          = 0;
    while (sent < RandomRequests) begin
      rrs_req_t desc;
      int beats;
      beats = rand_percent(90) ? 1 + rand_below(640) : rand_below(1024);
      desc = make_req(
          rand_percent(
              90
          ) ? rand_below(
              3
          ) : 3,
          beats,
          rand_percent(
              90
          ) ? rand_below(
              10
          ) : rand_below(
              PageTypeCount
          ),
          rand_below(
              GroupCount
          ),
          rand_below(
              LlrTableCount
          ),
          rand_percent(
              5
          ) ? 0 : rand_below(
              64
          ),
          rand_percent(
              50)
      );
      sched_intake_hold = rand_percent(5);
      settle();
      if (rand_percent(3)) regs_history[rand_below(GroupCount)] = StepBits'(rand_word());
      if (rand_percent(2)) begin
        regs_cfg.retry_steps =
            StepCountBits'(rand_percent(80) ? 1 + rand_below(32) : rand_below(64));
      end
      if (rand_percent(2)) begin
        int entry;
        int low;
        entry = rand_below(LevelEntries);
        low   = rand_below(256) - 128;
        set_range(entry, low, low + rand_below(128 - low));
      end
      if (rand_percent(2)) regs_llr_cfg[rand_below(LlrTableCount)].soft_step = 8'(rand_below(24));
      if (rand_percent(70)) begin
        req_valid = 1'b1;
        req_desc  = desc;
        while (!req_ready) begin
          step();
          sched_intake_hold = rand_percent(5);
          settle();
        end
        step();
        req_valid = 1'b0;
        sent++;
      end else begin
        step();
      end
    end
    sched_intake_hold = 1'b0;
    ready_percent = 100;
    wait_cycles(50);
    auto_post = 0;
    sched_intake_done = '0;
    drain();
  endtask

  task automatic test_reset_in_traffic();
    int waited;
    int mark;
    ready_percent = 0;
    for (int index = 0; index < 5; index++) begin
      send_req(make_req(index % 3, 16, 1, index, 0, 3, 0));
    end
    send_req(make_req(3, 16, 1, 0, 0, 3, 0));
    wait_cycles(3);
    post_mask(CtxCount'(8'b0000_0111));
    wait_cycles(2);
    expect_true(cmp_valid && (in_flight == 6), "traffic not in progress at reset");
    // The request is presented throughout the reset and is taken in the first
    // cycle that ready allows
    req_valid = 1'b1;
    req_desc  = make_req(1, 24, 2, 6, 0, 2, 1);
    apply_reset(3);
    settle();
    expect_true(!cmp_valid, "completion presented right after reset");
    expect_true(req_ready, "not ready in the first cycle after reset");
    mark = started_total;
    step();
    req_valid = 1'b0;
    ready_percent = 100;
    waited = 0;
    while (started_total == mark || in_flight != 1) begin
      step();
      if (++waited > 20) fail("request after reset not started");
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    req_valid         = 1'b0;
    req_desc          = '0;
    sched_intake_hold = 1'b0;
    load_tables();
    repeat (3) step();
    rst_n = 1'b1;
    step();

    test_invalid_cases();
    test_history();
    test_soft_range();
    test_exhaustion();
    test_backpressure();
    test_hold();
    test_random();
    test_reset_in_traffic();
    wait_cycles(10);

    expect_true(multi_post_total > 10, "few cycles posted several contexts");
    $display("accepted %0d, invalid %0d, range fails %0d, completed %0d, multiple posts %0d",
             accepted_total, invalid_total, range_fail_total, completed_total, multi_post_total);
    $display("PASS rrs-intake");
    $finish;
  end

endmodule
