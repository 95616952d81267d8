// =============================================================================
// tb_rrs_cmd.sv
// Unit testbench of the sequencer's command walker
// =============================================================================

module tb_rrs_cmd;

  import ryg_pkg::*;
  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h7c3d_0a51;
  localparam int CycleLimit = 3_000_000;
  localparam int WaitLimit = 100_000;
  localparam int ErrorLimit = 20;
  localparam int EmptyDoneLimit = 6;
  localparam int GapLimit = 3;
  localparam int FirstEntryLimit = 3;
  localparam int RandomRounds = 16;
  localparam int RandomJobs = 400;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b1;

  rrs_cfg_t                             regs_cfg;
  level_entry_t [     LevelEntries-1:0] regs_level_table;
  logic         [TemplateIndexBits-1:0] cmd_regs_tpl_index;
  logic         [                 15:0] regs_cmd_tpl_entry;
  logic                                 levels_cmd_job_valid;
  logic                                 cmd_levels_job_ready;
  rrs_job_t                             levels_cmd_job;
  logic                                 sched_cmd_flush;
  logic                                 cmd_sched_op_done_valid;
  rrs_op_done_t                         cmd_sched_op_done;
  logic                                 cmd_sched_timeout_valid;
  rrs_timeout_t                         cmd_sched_timeout;
  logic                                 phy_cmd_valid;
  logic                                 phy_cmd_ready;
  phy_entry_t                           phy_cmd_entry;
  logic                                 phy_flush;
  logic                                 phy_data_valid;
  logic                                 phy_data_last;
  logic                                 cmd_data_dout_valid;
  logic                                 data_cmd_dout_pop;
  rrs_dout_t                            cmd_data_dout;
  logic                                 cmd_data_flush;

  always #5 clk = ~clk;

  ryg_rrs_cmd u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_cfg               (regs_cfg),
      .regs_level_table       (regs_level_table),
      .cmd_regs_tpl_index     (cmd_regs_tpl_index),
      .regs_cmd_tpl_entry     (regs_cmd_tpl_entry),
      .levels_cmd_job_valid   (levels_cmd_job_valid),
      .cmd_levels_job_ready   (cmd_levels_job_ready),
      .levels_cmd_job         (levels_cmd_job),
      .sched_cmd_flush        (sched_cmd_flush),
      .cmd_sched_op_done_valid(cmd_sched_op_done_valid),
      .cmd_sched_op_done      (cmd_sched_op_done),
      .cmd_sched_timeout_valid(cmd_sched_timeout_valid),
      .cmd_sched_timeout      (cmd_sched_timeout),
      .phy_cmd_valid          (phy_cmd_valid),
      .phy_cmd_ready          (phy_cmd_ready),
      .phy_cmd_entry          (phy_cmd_entry),
      .phy_flush              (phy_flush),
      .phy_data_valid         (phy_data_valid),
      .cmd_data_dout_valid    (cmd_data_dout_valid),
      .data_cmd_dout_pop      (data_cmd_dout_pop),
      .cmd_data_dout          (cmd_data_dout),
      .cmd_data_flush         (cmd_data_flush)
  );

  // ---------------------------------------------------------------------------
  // Template table, read without a clock as the register unit does
  // ---------------------------------------------------------------------------
  logic [15:0] tpl_mem[TemplateDepth];

  assign regs_cmd_tpl_entry = tpl_mem[cmd_regs_tpl_index];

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
  // Environment settings, changed by the tests
  // ---------------------------------------------------------------------------
  int ready_percent = 100;
  bit ready_block = 0;
  int wait_cycles_max = 2;
  int wait_rb_cycles = 0;
  int beat_percent = 100;
  bit beat_block = 0;
  int burst_delay_max = 2;
  bit pop_random = 0;
  int pop_percent = 100;
  int job_percent = 100;
  int flush_percent = 0;

  // ---------------------------------------------------------------------------
  // PHY model
  // ---------------------------------------------------------------------------
  // The PHY starts an entry when it accepts it and accepts the next one only
  // when the current one can end, so after a DOUT it is ready in the cycle of
  // the last beat. A flush ends the entry being executed.
  int burst_left;
  int burst_delay;
  int phy_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_cmd_ready  <= 1'b0;
      phy_data_valid <= 1'b0;
      phy_data_last  <= 1'b0;
      burst_left = 0;
      burst_delay = 0;
      phy_wait = 0;
    end else begin
      bit beat;
      if (phy_flush) begin
        burst_left = 0;
        phy_wait   = 0;
      end else if (phy_cmd_valid && phy_cmd_ready) begin
        case (phy_cmd_entry.kind)
          PhyDout: begin
            burst_left  = int'(phy_cmd_entry.arg);
            burst_delay = rand_below(burst_delay_max + 1);
          end
          PhyWait:   phy_wait = rand_below(wait_cycles_max + 1);
          PhyWaitRb: phy_wait = wait_rb_cycles;
          default:   phy_wait = 0;
        endcase
      end else if (phy_wait > 0) begin
        phy_wait--;
      end
      beat = 1'b0;
      if (burst_left > 0) begin
        if (burst_delay > 0) burst_delay--;
        else if (!beat_block && rand_percent(beat_percent)) beat = 1'b1;
      end
      phy_data_valid <= beat;
      phy_data_last  <= beat && (burst_left == 1);
      if (beat) burst_left--;
      phy_cmd_ready <= !ready_block && (phy_wait == 0) && (burst_left == 0) && rand_percent(
          ready_percent
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Data path model
  // ---------------------------------------------------------------------------
  // The data path pops the head at the last beat of its burst. For the full
  // queue tests it pops at random instead, well behind the bursts.
  logic pop_random_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_random_q <= 1'b0;
    end else begin
      pop_random_q <= rand_percent(pop_percent);
    end
  end

  assign data_cmd_dout_pop = cmd_data_dout_valid &&
      (pop_random ? pop_random_q : (phy_data_valid && phy_data_last));

  // ---------------------------------------------------------------------------
  // Flush source
  // ---------------------------------------------------------------------------
  bit flush_request;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_cmd_flush <= 1'b0;
    end else begin
      sched_cmd_flush <= flush_request || (flush_percent > 0 && rand_below(1000) < flush_percent);
      flush_request = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Job source
  // ---------------------------------------------------------------------------
  rrs_job_t job_fifo  [$];
  bit       job_shown;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      levels_cmd_job_valid <= 1'b0;
      job_shown = 1'b0;
    end else begin
      if (levels_cmd_job_valid && cmd_levels_job_ready) begin
        void'(job_fifo.pop_front());
        job_shown = 1'b0;
      end
      if (!job_shown && job_fifo.size() > 0 && rand_percent(job_percent)) begin
        job_shown = 1'b1;
        levels_cmd_job <= job_fifo[0];
      end
      levels_cmd_job_valid <= job_shown;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the walker
  // ---------------------------------------------------------------------------
  typedef struct {
    phy_entry_t entry;
    rrs_dout_t  dout;
    int         job_id;
    bit         job_final;
    bit         job_last;
    logic [2:0] ctx;
    int         tpl_kind;
    int         tpl_arg;
    int         din_encoding;
  } exp_entry_t;

  typedef struct {
    int           job_id;
    rrs_op_done_t done;
    bit           empty;
    int           take_cycle;
    int           due;
  } exp_done_t;

  exp_entry_t exp_entries[$];
  exp_done_t  exp_done   [$];
  rrs_dout_t  exp_queue  [$];

  function automatic int mode_base(cell_mode_e mode);
    case (mode)
      ModeSlc: return 0;
      ModeMlc: return 1;
      ModeTlc: return 4;
      default: return 11;
    endcase
  endfunction

  function automatic int mode_levels(cell_mode_e mode);
    case (mode)
      ModeSlc: return 1;
      ModeMlc: return 3;
      ModeTlc: return 7;
      default: return 15;
    endcase
  endfunction

  // Offset byte, bit by bit from the RLS encoding rules
  function automatic logic [7:0] encode_offset(int offset, int encoding, int width, int position,
                                               logic [7:0] constant);
    logic [7:0] result;
    int field;
    int magnitude;
    case (encoding)
      1: begin
        magnitude = (offset < 0) ? -offset : offset;
        field = magnitude % (1 << (width - 1));
        if (offset < 0) field += 1 << (width - 1);
      end
      2:       field = (offset + (1 << (width - 1)) + 256) % (1 << width);
      default: field = (offset + 256) % (1 << width);
    endcase
    result = constant;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (position + bit_index < 8) result[position+bit_index] = 1'((field >> bit_index) & 1);
    end
    return result;
  endfunction

  function automatic logic [7:0] level_byte(rrs_job_t job, int level);
    level_entry_t entry;
    int offset;
    if (level >= mode_levels(job.mode)) return 8'h00;
    entry  = regs_level_table[mode_base(job.mode)+level];
    offset = int'($signed(job.offsets[level]));
    return encode_offset(
        offset, int'(entry.encoding), int'(entry.field_width), int'(entry.bit_pos), entry.const_bits
    );
  endfunction

  // Coverage counts
  int           kinds_seen        [16];
  int           din_encodings_seen[ 2] [3];
  int           din_invalid_seen;
  int           row_bytes_seen    [ 4];
  int           column_bytes_seen [ 2];
  int           dout_as_end_seen;
  int           reserved_end_seen;
  int           wraps_seen;
  int           limits_seen;
  int           empty_last_seen;
  int           skips_seen;

  // Poll and data-out templates that end without a DOUT, reported as timeouts
  // at the walker's own pace
  rrs_timeout_t missing_dout      [ $];
  int           missing_dout_seen;

  function automatic int job_entries(rrs_job_t job, int job_id, ref exp_entry_t list[$]);
    int count;
    bit job_dout;
    count = 0;
    if (job.skip) return 0;
    job_dout = (job.kind == JobPoll) || (job.kind == JobDataOut);
    for (int step = 0; step < TemplateDepth; step++) begin
      logic [15:0] word;
      int kind;
      int arg;
      exp_entry_t item;
      word = tpl_mem[(int'(job.start)+step)%TemplateDepth];
      kind = int'(word[15:12]);
      arg  = int'(word[11:0]);
      if (kind == 0) break;
      if (kind >= 12) begin
        reserved_end_seen++;
        break;
      end
      if (kind == 10 && !job_dout) begin
        dout_as_end_seen++;
        break;
      end
      if (int'(job.start) + step == TemplateDepth) wraps_seen++;
      if (step == TemplateDepth - 1) limits_seen++;
      item.job_id          = job_id;
      item.job_final       = 1'b0;
      item.job_last        = job.last;
      item.ctx             = job.ctx;
      item.entry.target    = job.die;
      item.dout            = '0;
      item.dout.kind       = job.dout_kind;
      item.dout.soft_index = job.soft_index;
      item.dout.ctx        = job.ctx;
      item.dout.die        = job.die;
      item.dout.beats      = (job.kind == JobPoll) ? 10'd1 : job.beats;
      item.dout.buffer     = job.buffer;
      item.dout.tag        = job.tag;
      item.dout.llr_table  = job.llr_table;
      item.tpl_kind        = kind;
      item.tpl_arg         = arg;
      item.din_encoding    = -1;
      if (kind == 6 || kind == 11) begin
        int level;
        level = (kind == 6) ? int'(job.named_level) : arg % 16;
        if (level < mode_levels(job.mode))
          item.din_encoding = int'(regs_level_table[mode_base(job.mode)+level].encoding);
      end
      case (kind)
        1: begin
          item.entry.kind = PhyCmd;
          item.entry.arg  = 16'(arg % 256);
        end
        2: begin
          item.entry.kind = PhyAddr;
          item.entry.arg  = 16'(arg % 256);
        end
        3: begin
          item.entry.kind = PhyAddr;
          item.entry.arg  = 16'((int'(job.column) >> (8 * (arg % 2))) % 256);
        end
        4: begin
          item.entry.kind = PhyAddr;
          item.entry.arg  = (arg % 4 == 3) ? 16'h0 : 16'((int'(job.row) >> (8 * (arg % 4))) % 256);
        end
        5: begin
          item.entry.kind = PhyDin;
          item.entry.arg  = 16'(arg % 256);
        end
        6: begin
          item.entry.kind = PhyDin;
          item.entry.arg  = 16'(level_byte(job, int'(job.named_level)));
        end
        7: begin
          item.entry.kind = PhyWait;
          item.entry.arg  = 16'(arg);
        end
        8: begin
          item.entry.kind = PhyWaitRb;
          item.entry.arg  = 16'h0;
        end
        9: begin
          item.entry.kind = PhyTiming;
          item.entry.arg  = 16'(arg);
        end
        10: begin
          item.entry.kind = PhyDout;
          item.entry.arg  = 16'(item.dout.beats);
        end
        default: begin
          item.entry.kind = PhyDin;
          item.entry.arg  = 16'(level_byte(job, arg % 16));
        end
      endcase
      list.push_back(item);
      count++;
      if (kind == 10) break;
    end
    if (count > 0) list[list.size()-1].job_final = 1'b1;
    if (job_dout && (count == 0 || list[list.size()-1].tpl_kind != 10)) begin
      rrs_timeout_t missing;
      missing = '{burst: 1'b0, ctx: job.ctx, die: job.die};
      missing_dout.push_back(missing);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int           cycle;
  int           errors;
  int           jobs_taken;
  int           entries_checked;
  int           done_seen;
  int           timeouts_seen;
  int           burst_timeouts_seen;
  int           flushes_seen;
  int           queue_full_seen;
  int           flush_in_burst_seen;
  int           flush_in_template_seen;
  int           reset_in_traffic_seen;
  int           dout_waits_seen;

  // Previous-cycle state
  bit           prev_valid;
  bit           prev_ready;
  bit           prev_flush_request;
  phy_entry_t   prev_entry;
  int           cycles_since_reset;

  // Watchdog model
  int           watchdog_count;
  bit           watchdog_fired;
  bit           timeout_expected;
  rrs_timeout_t timeout_payload;

  // Throughput measurement
  bit           measure;
  int           last_fire_cycle;
  int           last_fire_job;
  bit           last_fire_dout;
  int           gap_inside_max;
  int           gap_between_max;
  int           first_entry_max;
  int           first_entry_pending_job;
  int           first_entry_take_cycle;
  int           last_beat_cycle;
  int           beat_to_entry_max;
  bit           beat_wait_pending;
  int           take_cycles             [int];

  task automatic fail(string message);
    errors++;
    $display("FAIL rrs-cmd cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $display("FAIL rrs-cmd: too many errors");
      $fatal(1, message);
    end
  endtask

  function automatic string entry_text(phy_entry_t entry);
    return $sformatf("kind %0d target %0d arg %04h", entry.kind, entry.target, entry.arg);
  endfunction

  task automatic clear_model();
    exp_entries.delete();
    missing_dout.delete();
    exp_done.delete();
    exp_queue.delete();
    watchdog_count = 0;
    watchdog_fired = 0;
    timeout_expected = 0;
    first_entry_pending_job = -1;
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) begin
      fail("cycle limit reached");
      $fatal(1, "cycle limit");
    end
    if (!rst_n) begin
      if (!phy_flush || phy_cmd_valid || cmd_levels_job_ready || cmd_data_dout_valid ||
          cmd_sched_op_done_valid || cmd_sched_timeout_valid)
        fail("outputs not quiet in reset");
      clear_model();
      prev_valid         = 0;
      prev_flush_request = 0;
      cycles_since_reset = 0;
    end else begin
      check_cycle();
      cycles_since_reset++;
    end
  end

  task automatic check_cycle();
    bit fire;
    bit take;
    bit stall;
    bit restart;
    exp_entry_t item;

    fire = phy_cmd_valid && phy_cmd_ready;
    take = levels_cmd_job_valid && cmd_levels_job_ready;

    // Flush cycle: the first cycle after reset and the cycle after a request
    if (cycles_since_reset == 0 || prev_flush_request) begin
      if (!phy_flush || phy_cmd_valid || cmd_levels_job_ready)
        fail("flush cycle without flush, or with an entry or a job taken");
      if (prev_flush_request) flushes_seen++;
    end else if (phy_flush) begin
      fail("flush without a request");
    end
    if (cmd_data_flush != phy_flush) fail("data flush differs from the PHY flush");
    if (sched_cmd_flush && cmd_levels_job_ready) fail("job ready in a flush request");
    if (!phy_flush && !sched_cmd_flush && cycles_since_reset > 0 && !cmd_levels_job_ready &&
        !u_dut.next_valid_q)
      fail("job not ready with the spare slot free");

    // Presented entry held until taken
    if (prev_valid && !prev_ready && !prev_flush_request) begin
      if (!phy_cmd_valid || phy_cmd_entry != prev_entry) fail("presented entry changed");
    end

    // DOUT queue
    if (phy_cmd_valid && phy_cmd_entry.kind == PhyDout) begin
      if (exp_queue.size() >= 2) fail("DOUT presented with the queue full");
    end
    if (cmd_data_dout_valid != (exp_queue.size() != 0))
      fail($sformatf("queue head valid %0d, model holds %0d", cmd_data_dout_valid, exp_queue.size()
           ));
    else if (cmd_data_dout_valid && cmd_data_dout != exp_queue[0])
      fail($sformatf("queue head %p, expected %p", cmd_data_dout, exp_queue[0]));
    if (exp_queue.size() == 2) queue_full_seen++;
    if (u_dut.dec_valid_s1 && !u_dut.dec_end_s1 && u_dut.dec_is_dout && !u_dut.skid_valid_q &&
        !u_dut.dout_room)
      dout_waits_seen++;

    // Watchdog pulse decided in the previous cycle
    if (cmd_sched_timeout_valid && !timeout_expected && missing_dout.size() != 0 &&
        cmd_sched_timeout == missing_dout[0]) begin
      void'(missing_dout.pop_front());
      missing_dout_seen++;
    end else if (cmd_sched_timeout_valid != timeout_expected)
      fail($sformatf(
           "timeout %0d %p, expected %0d, %0d templates without a DOUT pending",
           cmd_sched_timeout_valid,
           cmd_sched_timeout,
           timeout_expected,
           missing_dout.size()
           ));
    else if (timeout_expected && cmd_sched_timeout != timeout_payload)
      fail($sformatf("timeout %p, expected %p", cmd_sched_timeout, timeout_payload));
    if (cmd_sched_timeout_valid) begin
      timeouts_seen++;
      if (cmd_sched_timeout.burst) burst_timeouts_seen++;
    end

    // Watchdog model
    stall = (phy_cmd_valid && !phy_cmd_ready) || (exp_queue.size() != 0 && !phy_data_valid);
    restart = fire || phy_data_valid;
    timeout_expected = 0;
    if (sched_cmd_flush || phy_flush) begin
      watchdog_count = 0;
      watchdog_fired = 0;
    end else if (restart) begin
      watchdog_count = 0;
    end else if (stall) begin
      if (watchdog_count < 65535) watchdog_count++;
      if (!watchdog_fired && regs_cfg.watchdog != 0 && watchdog_count >= int'(regs_cfg.watchdog))
      begin
        watchdog_fired = 1;
        timeout_expected = 1;
        timeout_payload.burst = (exp_queue.size() != 0);
        if (exp_queue.size() != 0) begin
          timeout_payload.ctx = exp_queue[0].ctx;
          timeout_payload.die = exp_queue[0].die;
        end else begin
          timeout_payload.ctx = (exp_entries.size() != 0) ? exp_entries[0].ctx : '0;
          timeout_payload.die = phy_cmd_entry.target;
        end
      end
    end

    // Operation done
    check_done();

    // Last beat with an entry waiting behind it
    if (phy_data_valid && phy_data_last) begin
      last_beat_cycle   = cycle;
      beat_wait_pending = phy_cmd_valid;
    end

    // Transfer
    if (fire) begin
      if (exp_entries.size() == 0) begin
        fail($sformatf("unexpected entry %s", entry_text(phy_cmd_entry)));
      end else begin
        item = exp_entries.pop_front();
        if (phy_cmd_entry != item.entry)
          fail($sformatf(
               "entry %s, expected %s (job %0d)",
               entry_text(
                   phy_cmd_entry
               ),
               entry_text(
                   item.entry
               ),
               item.job_id
               ));
        entries_checked++;
        count_kinds(item);
        if (measure) measure_fire(item);
        if (item.job_final && item.job_last && !sched_cmd_flush) mark_done(item.job_id, cycle + 1);
        if (phy_cmd_entry.kind == PhyDout && !sched_cmd_flush) exp_queue.push_back(item.dout);
      end
    end

    // Pops, after the push of this edge
    if (data_cmd_dout_pop) begin
      if (exp_queue.size() == 0) fail("pop of an empty queue");
      else void'(exp_queue.pop_front());
    end

    // Empty last jobs are due once every entry ahead of them has gone
    for (int index = 0; index < exp_done.size(); index++) begin
      if (exp_done[index].empty && exp_done[index].due < 0 && !entries_before(
              exp_done[index].job_id
          ))
        exp_done[index].due = cycle + EmptyDoneLimit;
    end

    // Flush request drops every job held and the queue
    if (sched_cmd_flush) begin
      if (exp_queue.size() != 0) flush_in_burst_seen++;
      if (exp_entries.size() != 0) flush_in_template_seen++;
      clear_model();
    end

    // Job taken at this edge
    if (take) begin
      take_job(levels_cmd_job);
    end


    prev_valid         = phy_cmd_valid;
    prev_ready         = phy_cmd_ready;
    prev_flush_request = sched_cmd_flush;
    prev_entry         = phy_cmd_entry;
  endtask

  function automatic bit entries_before(int job_id);
    return exp_entries.size() != 0 && exp_entries[0].job_id < job_id;
  endfunction

  task automatic count_kinds(exp_entry_t item);
    kinds_seen[item.tpl_kind]++;
    if (item.tpl_kind == 6 || item.tpl_kind == 11) begin
      if (item.din_encoding < 0) din_invalid_seen++;
      else din_encodings_seen[item.tpl_kind==11][item.din_encoding]++;
    end
    if (item.tpl_kind == 3) column_bytes_seen[item.tpl_arg%2]++;
    if (item.tpl_kind == 4) row_bytes_seen[item.tpl_arg%4]++;
  endtask

  task automatic mark_done(int job_id, int due);
    foreach (exp_done[index]) begin
      if (exp_done[index].job_id == job_id) exp_done[index].due = due;
    end
  endtask

  task automatic check_done();
    exp_done_t head;
    if (cmd_sched_op_done_valid) begin
      done_seen++;
      if (exp_done.size() == 0) begin
        fail("op done with no last job owed");
      end else begin
        head = exp_done.pop_front();
        if (cmd_sched_op_done != head.done)
          fail($sformatf(
               "op done %p, expected %p (job %0d)", cmd_sched_op_done, head.done, head.job_id));
        if (head.due < 0) fail($sformatf("op done of job %0d too early", head.job_id));
        else if (!head.empty && cycle != head.due)
          fail($sformatf(
               "op done of job %0d in cycle %0d, expected %0d", head.job_id, cycle, head.due));
        else if (head.empty && cycle < head.take_cycle + 2)
          fail($sformatf("op done of empty job %0d too soon after its take", head.job_id));
        else if (head.empty && cycle > head.due)
          fail($sformatf("op done of empty job %0d late", head.job_id));
      end
    end
    if (exp_done.size() != 0 && exp_done[0].due >= 0 && cycle > exp_done[0].due) begin
      fail($sformatf("op done of job %0d missing", exp_done[0].job_id));
      void'(exp_done.pop_front());
    end
  endtask

  task automatic take_job(rrs_job_t job);
    int count;
    exp_done_t done;
    jobs_taken++;
    take_cycles[jobs_taken] = cycle;
    count = job_entries(job, jobs_taken, exp_entries);
    if (job.skip) skips_seen++;
    if (job.last) begin
      done.job_id     = jobs_taken;
      done.done.kind  = job.op;
      done.done.ctx   = job.ctx;
      done.done.die   = job.die;
      done.empty      = (count == 0);
      done.take_cycle = cycle;
      done.due        = -1;
      if (count == 0) empty_last_seen++;
      exp_done.push_back(done);
    end
    if (measure && count > 0 && exp_entries.size() == count && !u_dut.walk_active_q &&
        !u_dut.dec_valid_s1) begin
      first_entry_pending_job = jobs_taken;
      first_entry_take_cycle  = cycle;
    end
  endtask

  task automatic measure_fire(exp_entry_t item);
    int gap;
    gap = cycle - last_fire_cycle;
    if (item.job_id == first_entry_pending_job) begin
      if (cycle - first_entry_take_cycle > first_entry_max)
        first_entry_max = cycle - first_entry_take_cycle;
      first_entry_pending_job = -1;
    end
    // Only entries that were waiting count, not those of a job taken later
    if (last_fire_dout) begin
      if (beat_wait_pending && cycle - last_beat_cycle > beat_to_entry_max)
        beat_to_entry_max = cycle - last_beat_cycle;
    end else if (item.job_id == last_fire_job) begin
      if (gap > gap_inside_max) gap_inside_max = gap;
    end else if (item.job_id == last_fire_job + 1 && take_cycles[item.job_id] < last_fire_cycle) begin
      if (gap > gap_between_max) gap_between_max = gap;
    end
    beat_wait_pending = 0;
    last_fire_cycle = cycle;
    last_fire_job = item.job_id;
    last_fire_dout = (item.entry.kind == PhyDout);
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  // Idle: no job waiting, nothing held, the queue empty
  task automatic wait_idle();
    int waited;
    waited = 0;
    while (job_fifo.size() != 0 || levels_cmd_job_valid || exp_entries.size() != 0 ||
           exp_done.size() != 0 || exp_queue.size() != 0 || u_dut.walk_active_q ||
           u_dut.dec_valid_s1 || u_dut.out_valid_q || u_dut.skid_valid_q || burst_left != 0) begin
      step();
      if (++waited > WaitLimit) begin
        fail($sformatf(
             "not idle: %0d jobs, %0d entries, %0d done, %0d queued",
             job_fifo.size(),
             exp_entries.size(),
             exp_done.size(),
             exp_queue.size()
             ));
        return;
      end
    end
    step();
  endtask

  task automatic flush();
    flush_request = 1'b1;
    step();
    step();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    job_fifo.delete();
    wait_cycles(cycles);
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  function automatic void put(int index, int kind, int arg);
    tpl_mem[index%TemplateDepth] = 16'((kind << 12) | (arg & 'hFFF));
  endfunction

  function automatic logic [7:0] rand_offset();
    case (rand_below(
        8
    ))
      0:       return 8'h80;
      1:       return 8'h7F;
      2:       return 8'h00;
      3:       return 8'hFF;
      default: return 8'(rand_word());
    endcase
  endfunction

  function automatic rrs_job_t make_job(rrs_job_kind_e kind, int start, bit last);
    rrs_job_t job;
    job             = '0;
    job.op          = rrs_op_kind_e'(rand_below(4));
    job.kind        = kind;
    job.skip        = 1'b0;
    job.last        = last;
    job.start       = 7'(start);
    job.ctx         = 3'(rand_word());
    job.die         = 2'(rand_word());
    job.row         = 24'(rand_word());
    job.column      = 16'(rand_word());
    job.beats       = 10'(rand_percent(97) ? 1 + rand_below(12) : 1 + rand_below(CwBeatsMax));
    job.mode        = cell_mode_e'(rand_below(4));
    job.named_level = 4'(rand_percent(85) ? rand_below(mode_levels(job.mode)) : rand_below(16));
    for (int level = 0; level < ModeLevels; level++) job.offsets[level] = rand_offset();
    job.dout_kind  = rrs_dout_kind_e'(rand_below(5));
    job.soft_index = 3'(rand_word());
    job.buffer     = 1'(rand_word());
    job.tag        = 4'(rand_word());
    job.llr_table  = 2'(rand_word());
    return job;
  endfunction

  function automatic rrs_job_t random_job();
    rrs_job_t job;
    job = make_job(rrs_job_kind_e'(rand_below(4)), rand_below(TemplateDepth), rand_percent(40));
    job.skip = rand_percent(4);
    return job;
  endfunction

  // Level table with every encoding, valid widths and positions
  task automatic random_level_table();
    for (int index = 0; index < LevelEntries; index++) begin
      level_entry_t entry;
      int width;
      entry                   = level_entry_t'({rand_word(), rand_word()});
      entry.encoding          = encoding_e'(rand_below(3));
      width                   = 1 + rand_below(8);
      entry.field_width       = 4'(width);
      entry.bit_pos           = 3'(rand_below(9 - width));
      entry.const_bits        = 8'(rand_word());
      regs_level_table[index] = entry;
    end
  endtask

  // Random templates of every kind, with a fair share of ends
  task automatic random_templates();
    for (int index = 0; index < TemplateDepth; index++) begin
      int pick;
      int kind;
      pick = rand_below(100);
      if (pick < 10) kind = 0;
      else if (pick < 14) kind = 12 + rand_below(4);
      else if (pick < 22) kind = 10;
      else if (pick < 32) kind = 11;
      else kind = 1 + rand_below(9);
      put(index, kind, (kind == 11 && rand_percent(80)) ? rand_below(16) : int'(rand_word()));
    end
  endtask

  task automatic send(rrs_job_t job);
    job_fifo.push_back(job);
  endtask

  task automatic expect_true(bit condition, string message);
    if (!condition) fail(message);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Every kind once in a level job, in a poll and in a data-out job
  task automatic test_kinds();
    int start_count;
    start_count = entries_checked;
    put(0, 1, 'h5EF);
    put(1, 2, 'h1A2);
    put(2, 3, 0);
    put(3, 3, 1);
    put(4, 4, 0);
    put(5, 4, 1);
    put(6, 4, 2);
    put(7, 4, 3);
    put(8, 5, 'h3C4);
    put(9, 6, 0);
    put(10, 7, 'hABC);
    put(11, 8, 'h123);
    put(12, 9, 'hFED);
    put(13, 11, 2);
    put(14, 10, 0);
    put(15, 1, 'h77);
    put(16, 0, 'h111);
    // Poll: CMD, ADDR_ROW, DOUT, then entries never reached
    put(20, 1, 'h78);
    put(21, 4, 0);
    put(22, 10, 'hFFF);
    put(23, 1, 'h99);
    put(24, 0, 0);
    // Reserved kinds end a template
    put(30, 1, 'h31);
    put(31, 13, 'h1);
    put(32, 1, 'h32);
    put(33, 0, 0);
    send(make_job(JobLevel, 0, 1));
    send(make_job(JobRead, 0, 0));
    send(make_job(JobPoll, 20, 1));
    send(make_job(JobDataOut, 0, 1));
    send(make_job(JobDataOut, 20, 0));
    send(make_job(JobRead, 30, 1));
    for (int code = 12; code < 16; code++) begin
      put(31, code, 0);
      wait_idle();
      send(make_job(JobLevel, 30, 1));
    end
    wait_idle();
    expect_true(entries_checked - start_count == 14 + 14 + 3 + 15 + 3 + 1 + 4, "kind test count");
  endtask

  // Both offset kinds with every encoding, and a feature of four levels
  task automatic test_encodings();
    for (int round = 0; round < 60; round++) begin
      random_level_table();
      put(40, 1, 'hEF);
      put(41, 2, 'h89);
      put(42, 6, 0);
      put(43, 11, 0);
      put(44, 11, 1);
      put(45, 11, 2);
      put(46, 11, 3);
      put(47, 11, rand_below(16));
      put(48, 0, 0);
      for (int job_index = 0; job_index < 8; job_index++) begin
        rrs_job_t job;
        job = make_job(JobLevel, 40, job_index == 7);
        if (round % 4 == 0) job.mode = ModeTlc;
        send(job);
      end
      wait_idle();
    end
  endtask

  // A template across entry 127, and one with no END at all
  task automatic test_wrap_and_limit();
    int start_count;
    put(124, 1, 'h01);
    put(125, 2, 'h02);
    put(126, 4, 1);
    put(127, 3, 1);
    put(0, 11, 0);
    put(1, 7, 5);
    put(2, 0, 0);
    send(make_job(JobLevel, 124, 1));
    send(make_job(JobRead, 126, 1));
    wait_idle();
    for (int index = 0; index < TemplateDepth; index++) put(index, 1 + rand_below(6), index);
    start_count = entries_checked;
    send(make_job(JobRead, 77, 1));
    send(make_job(JobLevel, 0, 0));
    wait_idle();
    expect_true(entries_checked - start_count == 2 * TemplateDepth, "walk limit not 128 entries");
  endtask

  // Empty templates, skips and a DOUT taken as END
  task automatic test_empty_and_skip();
    rrs_job_t job;
    int start_count;
    put(50, 0, 0);
    put(51, 10, 0);
    put(52, 1, 'h10);
    put(53, 0, 0);
    start_count = done_seen;
    send(make_job(JobLevel, 50, 1));
    send(make_job(JobRead, 51, 1));
    job = make_job(JobLevel, 52, 1);
    job.skip = 1'b1;
    send(job);
    job = make_job(JobLevel, 52, 0);
    send(job);
    send(make_job(JobRead, 50, 1));
    job = make_job(JobPoll, 52, 0);
    job.skip = 1'b1;
    send(job);
    send(make_job(JobDataOut, 52, 1));
    wait_idle();
    expect_true(done_seen - start_count == 5, "op done count of empty and skipped jobs");
  endtask

  // PHY always ready and jobs always waiting
  task automatic test_back_to_back();
    ready_percent   = 100;
    wait_cycles_max = 0;
    burst_delay_max = 0;
    beat_percent    = 100;
    measure         = 1;
    last_fire_cycle = cycle;
    last_fire_job   = -10;
    for (int round = 0; round < 40; round++) begin
      random_templates();
      for (int job_index = 0; job_index < 20; job_index++) begin
        rrs_job_t job;
        job = random_job();
        job.skip = 1'b0;
        send(job);
      end
      wait_idle();
      // One job alone for the first-entry latency
      send(make_job(JobLevel, rand_below(TemplateDepth), 1));
      wait_idle();
    end
    measure         = 0;
    wait_cycles_max = 2;
    burst_delay_max = 2;
    $display("gaps: inside a template %0d, between templates %0d, first entry %0d, ",
             gap_inside_max, gap_between_max, first_entry_max, "last beat to next entry %0d",
             beat_to_entry_max);
    expect_true(gap_inside_max == 1, "entries of a template not back to back");
    expect_true(gap_between_max <= GapLimit, "gap between templates above its limit");
    expect_true(first_entry_max <= FirstEntryLimit, "first entry late after an idle walker");
    expect_true(beat_to_entry_max <= 1, "entry late after the last beat");
  endtask

  // Slow pops fill the queue, so DOUTs must wait for room
  task automatic test_queue_full();
    int start_count;
    start_count = queue_full_seen;
    pop_random  = 1;
    pop_percent = 3;
    put(60, 1, 'h70);
    put(61, 10, 0);
    put(62, 1, 'h05);
    put(63, 4, 0);
    put(64, 10, 0);
    for (int job_index = 0; job_index < 40; job_index++) begin
      send(make_job(JobPoll, 60, rand_percent(50)));
      send(make_job(JobDataOut, 62, rand_percent(50)));
    end
    wait_idle();
    pop_random  = 0;
    pop_percent = 100;
    expect_true(queue_full_seen > start_count, "queue never full");
    expect_true(dout_waits_seen > 0, "no DOUT waited for room");
  endtask

  // Watchdog on a presented entry, on a burst, and lowered below the count
  task automatic test_watchdog();
    int start_count;
    int burst_before;
    rrs_job_t job;
    put(70, 1, 'h11);
    put(71, 2, 'h22);
    put(72, 10, 0);
    put(73, 0, 0);

    // Entry never taken
    regs_cfg.watchdog = 16'd9;
    start_count = timeouts_seen;
    ready_block = 1;
    send(make_job(JobLevel, 70, 1));
    wait_cycles(40);
    expect_true(timeouts_seen == start_count + 1, "one timeout on a stuck entry");
    flush();
    ready_block = 0;
    wait_idle();

    // Burst that stops
    burst_before = burst_timeouts_seen;
    job = make_job(JobDataOut, 70, 1);
    job.beats = 10'd20;
    send(job);
    wait_cycles(8);
    beat_block = 1;
    wait_cycles(40);
    expect_true(burst_timeouts_seen == burst_before + 1, "one timeout on a stuck burst");
    flush();
    beat_block = 0;
    wait_idle();

    // A burst stalls, then an entry behind it: the burst is blamed
    burst_before = burst_timeouts_seen;
    send(make_job(JobPoll, 70, 0));
    send(make_job(JobLevel, 70, 1));
    beat_block = 1;
    wait_cycles(40);
    expect_true(burst_timeouts_seen == burst_before + 1, "burst not blamed ahead of an entry");
    flush();
    beat_block = 0;
    wait_idle();

    // Limit lowered below the running count
    start_count = timeouts_seen;
    regs_cfg.watchdog = 16'd200;
    ready_block = 1;
    send(make_job(JobLevel, 70, 1));
    wait_cycles(50);
    expect_true(timeouts_seen == start_count, "timeout start_count the limit");
    regs_cfg.watchdog = 16'd20;
    wait_cycles(3);
    expect_true(timeouts_seen == start_count + 1, "lowered limit did not expire at once");
    flush();
    ready_block = 0;
    wait_idle();

    // Disabled
    regs_cfg.watchdog = 16'd0;
    start_count = timeouts_seen;
    ready_block = 1;
    send(make_job(JobLevel, 70, 1));
    wait_cycles(100);
    expect_true(timeouts_seen == start_count, "timeout with the watchdog off");
    flush();
    ready_block = 0;
    wait_idle();
  endtask

  // Flush in mid-template and in mid-DOUT, then traffic goes on
  task automatic test_flush();
    int start_count;
    put(80, 1, 'h00);
    put(81, 2, 'h01);
    put(82, 2, 'h02);
    put(83, 4, 0);
    put(84, 4, 1);
    put(85, 1, 'h30);
    put(86, 0, 0);
    put(90, 1, 'h05);
    put(91, 10, 0);
    put(92, 0, 0);
    ready_percent = 50;
    for (int round = 0; round < 30; round++) begin
      rrs_job_t job;
      send(make_job(JobLevel, 80, 0));
      send(make_job(JobRead, 80, 1));
      wait_cycles(2 + rand_below(6));
      flush();
      wait_idle();
      job = make_job(JobDataOut, 90, 1);
      job.beats = 10'd30;
      send(job);
      send(make_job(JobLevel, 80, 1));
      wait_cycles(6 + rand_below(20));
      flush();
      wait_idle();
      start_count = entries_checked;
      send(make_job(JobRead, 80, 1));
      wait_idle();
      expect_true(entries_checked - start_count == 6, "walk after a flush");
    end
    ready_percent = 100;
  endtask

  // Reset in mid-traffic, with a job presented in the first cycle after it
  task automatic test_reset();
    int start_count;
    rrs_job_t job;
    put(100, 1, 'h60);
    put(101, 4, 0);
    put(102, 4, 1);
    put(103, 4, 2);
    put(104, 1, 'hD0);
    put(105, 0, 0);
    put(110, 1, 'h05);
    put(111, 10, 0);
    for (int round = 0; round < 10; round++) begin
      ready_percent = 60;
      job = make_job(JobDataOut, 110, 1);
      job.beats = 10'd40;
      send(job);
      send(make_job(JobLevel, 100, 1));
      wait_cycles(5 + rand_below(30));
      if (exp_entries.size() != 0 || exp_queue.size() != 0) reset_in_traffic_seen++;
      apply_reset(1 + rand_below(3));
      job = make_job(JobRead, 100, 1);
      job_fifo.push_front(job);
      job_shown            = 1'b1;
      levels_cmd_job       = job;
      levels_cmd_job_valid = 1'b1;
      start_count          = jobs_taken;
      step();
      step();
      expect_true(jobs_taken == start_count + 1,
                  "job of the first cycle after reset not taken next");
      start_count = entries_checked;
      wait_idle();
      expect_true(entries_checked - start_count == 5, "job after reset");
    end
    ready_percent = 100;
  endtask

  // Random templates, jobs, PHY, flushes and watchdog
  task automatic test_random();
    int flushes_before;
    flushes_before = flushes_seen;
    for (int round = 0; round < RandomRounds; round++) begin
      random_templates();
      random_level_table();
      ready_percent     = 30 + rand_below(71);
      beat_percent      = 40 + rand_below(61);
      wait_rb_cycles    = rand_below(6);
      job_percent       = 30 + rand_below(71);
      flush_percent     = (round % 4 == 3) ? 0 : 1 + rand_below(8);
      pop_random        = (round % 5 == 4);
      pop_percent       = 10 + rand_below(40);
      regs_cfg.watchdog = (round % 3 == 0) ? 16'd0 : 16'(4 + rand_below(30));
      for (int job_index = 0; job_index < RandomJobs; job_index++) begin
        send(random_job());
        while (job_fifo.size() > 4 || rand_percent(
            20
        )) begin
          step();
          if (rand_percent(2)) beat_block = !beat_block;
          if (rand_percent(2)) ready_block = !ready_block;
        end
      end
      beat_block = 0;
      ready_block = 0;
      flush_percent = 0;
      // A stuck burst from a flush-free round is cleared by a flush
      wait_cycles(200);
      if (exp_queue.size() != 0 || u_dut.out_valid_q) flush();
      wait_idle();
    end
    pop_random        = 0;
    ready_percent     = 100;
    beat_percent      = 100;
    wait_rb_cycles    = 0;
    job_percent       = 100;
    regs_cfg.watchdog = 16'd0;
    expect_true(flushes_seen - flushes_before > 20, "few flushes in random traffic");
  endtask

  initial begin
    int unsigned seed_arg;
    if ($value$plusargs("seed=%d", seed_arg)) rng_state = (seed_arg == 0) ? Seed : seed_arg;
    #1 rst_n = 1'b0;
    regs_cfg             = '0;
    regs_level_table     = '0;
    levels_cmd_job       = '0;
    levels_cmd_job_valid = 1'b0;
    flush_request        = 1'b0;
    for (int index = 0; index < TemplateDepth; index++) tpl_mem[index] = '0;
    random_level_table();
    wait_cycles(3);
    #1 rst_n = 1'b1;
    step();

    test_kinds();
    test_encodings();
    test_wrap_and_limit();
    test_empty_and_skip();
    test_back_to_back();
    test_queue_full();
    test_watchdog();
    test_flush();
    test_reset();
    test_random();
    wait_cycles(10);

    $display("jobs %0d, entries %0d, op done %0d, timeouts %0d (%0d on bursts), flushes %0d",
             jobs_taken, entries_checked, done_seen, timeouts_seen, burst_timeouts_seen,
             flushes_seen);
    $display("wraps %0d, 128-entry walks %0d, empty last jobs %0d, skips %0d, queue full %0d",
             wraps_seen, limits_seen, empty_last_seen, skips_seen, queue_full_seen);
    $display("flushes in a burst %0d, in a template %0d, resets in traffic %0d",
             flush_in_burst_seen, flush_in_template_seen, reset_in_traffic_seen);
    expect_true(wraps_seen > 0 && limits_seen > 0, "wrap or walk limit not covered");
    expect_true(dout_as_end_seen > 0 && reserved_end_seen > 0, "DOUT or reserved END not covered");
    expect_true(empty_last_seen > 0 && skips_seen > 0, "empty or skipped last job not covered");
    expect_true(missing_dout_seen > 0, "poll or data-out template without a DOUT not covered");
    for (int kind = 1; kind < 12; kind++) expect_true(kinds_seen[kind] > 0, "template kind missed");
    for (int encoding = 0; encoding < 3; encoding++) begin
      expect_true(din_encodings_seen[0][encoding] > 0, "DIN_OFFSET encoding missed");
      expect_true(din_encodings_seen[1][encoding] > 0, "DIN_LEVEL encoding missed");
    end
    expect_true(din_invalid_seen > 0, "level beyond the mode not covered");
    expect_true(flush_in_burst_seen > 0 && flush_in_template_seen > 0,
                "flush in a burst or in a template not covered");
    expect_true(reset_in_traffic_seen > 5, "few resets in traffic");
    for (int index = 0; index < 4; index++)
    expect_true(row_bytes_seen[index] > 0, "row byte missed");
    for (int index = 0; index < 2; index++)
    expect_true(column_bytes_seen[index] > 0, "column byte missed");
    if (errors == 0) $display("PASS rrs-cmd");
    else $display("FAIL rrs-cmd: %0d errors", errors);
    $finish;
  end

endmodule
