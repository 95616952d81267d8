// =============================================================================
// tb_seq.sv
// Unit testbench of the command sequencer
// =============================================================================

module tb_seq;

  import ryg_pkg::*;
  import seq_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h5e9_1a7e;
  localparam int CycleLimit = 2_000_000;
  localparam int WaitLimit = 5_000;
  localparam int RandomJobs = 3000;
  localparam int RandomRounds = 12;
  localparam int Watchdog = 12;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;

  logic                              regs_seq_table_write_valid;
  table_write_t                      regs_seq_table_write;
  logic                              regs_seq_table_read_valid;
  table_write_t                      regs_seq_table_read;
  logic                              seq_regs_table_read_data_valid;
  logic         [              31:0] seq_regs_table_read_data;
  logic         [              31:0] regs_seq_watchdog;
  logic                              sweep_seq_req_valid;
  seq_req_t                          sweep_seq_req;
  logic                              seq_sweep_req_ready;
  logic                              seq_sweep_idle;
  logic                              seq_sweep_timeout;
  logic                              seq_sweep_restore_timeout;
  logic         [LevelEntryBits-1:0] sweep_seq_level_select;
  level_entry_t                      seq_sweep_level_entry;
  logic                              sweep_unit_stop;
  logic                              phy_cmd_valid;
  logic                              phy_cmd_ready;
  phy_entry_t                        phy_cmd_entry;
  logic                              phy_flush;
  logic                              dlt_seq_credit;
  logic                              seq_dlt_dout_start;
  read_ctx_t                         seq_dlt_ctx;
  logic                              dlt_seq_burst_busy;
  logic                              dlt_seq_beat;
  logic                              seq_regs_busy;
  logic                              seq_regs_dout_hold;
  logic                              seq_regs_restore_pending;
  logic                              regs_seq_restore_discard;

  always #5 clk = ~clk;

  ryg_cmd_seq u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_seq_table_write_valid    (regs_seq_table_write_valid),
      .regs_seq_table_write          (regs_seq_table_write),
      .regs_seq_table_read_valid     (regs_seq_table_read_valid),
      .regs_seq_table_read           (regs_seq_table_read),
      .seq_regs_table_read_data_valid(seq_regs_table_read_data_valid),
      .seq_regs_table_read_data      (seq_regs_table_read_data),
      .regs_seq_watchdog             (regs_seq_watchdog),
      .sweep_seq_req_valid           (sweep_seq_req_valid),
      .sweep_seq_req                 (sweep_seq_req),
      .seq_sweep_req_ready           (seq_sweep_req_ready),
      .seq_sweep_idle                (seq_sweep_idle),
      .seq_sweep_timeout             (seq_sweep_timeout),
      .seq_sweep_restore_timeout     (seq_sweep_restore_timeout),
      .sweep_seq_level_select        (sweep_seq_level_select),
      .seq_sweep_level_entry         (seq_sweep_level_entry),
      .sweep_unit_stop               (sweep_unit_stop),
      .phy_cmd_valid                 (phy_cmd_valid),
      .phy_cmd_ready                 (phy_cmd_ready),
      .phy_cmd_entry                 (phy_cmd_entry),
      .phy_flush                     (phy_flush),
      .dlt_seq_credit                (dlt_seq_credit),
      .seq_dlt_dout_start            (seq_dlt_dout_start),
      .seq_dlt_ctx                   (seq_dlt_ctx),
      .dlt_seq_burst_busy            (dlt_seq_burst_busy),
      .dlt_seq_beat                  (dlt_seq_beat),
      .seq_regs_busy                 (seq_regs_busy),
      .seq_regs_dout_hold            (seq_regs_dout_hold),
      .seq_regs_restore_pending      (seq_regs_restore_pending),
      .regs_seq_restore_discard      (regs_seq_restore_discard)
  );

  // Stand-alone encoder for the exhaustive sweep
  logic signed [7:0] encode_offset_in;
  encoding_e         encode_encoding;
  logic        [3:0] encode_width;
  logic        [2:0] encode_position;
  logic        [7:0] encode_constant;
  logic        [7:0] encode_byte;

  ryg_offset_encode u_encode (
      .offset     (encode_offset_in),
      .encoding   (encode_encoding),
      .field_width(encode_width),
      .bit_pos    (encode_position),
      .const_bits (encode_constant),
      .offset_byte(encode_byte)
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
  // Environment settings, changed by the tests
  // ---------------------------------------------------------------------------
  int   ready_percent = 100;
  bit   ready_block = 0;
  int   wait_rb_cycles = 0;
  int   beat_percent = 100;
  bit   beat_block = 0;
  bit   beat_paced = 0;
  int   beat_first_wait = 0;
  int   beat_gap_wait = 0;
  int   refuse_cycles = 0;
  int   credit_delay = 0;
  bit   credit_block = 0;

  // ---------------------------------------------------------------------------
  // PHY and delta engine models
  // ---------------------------------------------------------------------------
  // The PHY accepts an entry only when it can start it, so it waits for the
  // die after WAIT_RB and for the last beat of a burst. Credit falls after
  // every DOUT and rises again after a random delay. The delta engine's beat
  // strobe follows each beat of the outstanding burst by one cycle, as its
  // intake registers it. Paced beats come after beat_first_wait cycles without
  // a beat from the DOUT transfer and then after beat_gap_wait cycles each, and
  // with refuse_cycles set every entry is refused for that many cycles.
  int   burst_remaining;
  int   phy_busy_cycles;
  int   credit_wait;
  int   beat_countdown;
  int   refused_run;
  logic phy_beat;
  logic burst_last_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_cmd_ready      <= 1'b0;
      dlt_seq_burst_busy <= 1'b0;
      dlt_seq_beat       <= 1'b0;
      phy_beat           <= 1'b0;
      burst_last_beat    <= 1'b0;
      dlt_seq_credit     <= 1'b0;
      burst_remaining = 0;
      phy_busy_cycles = 0;
      credit_wait     = 0;
      beat_countdown  = 0;
      refused_run     = 0;
    end else begin
      bit beat_next;

      // Burst
      if (phy_beat) burst_remaining--;
      if (sweep_unit_stop) burst_remaining = 0;
      if (seq_dlt_dout_start) begin
        burst_remaining = int'(phy_cmd_entry.arg);
        beat_countdown  = beat_first_wait;
      end
      if (beat_paced) begin
        beat_next = (burst_remaining != 0) && (beat_countdown == 0);
        if (beat_next) beat_countdown = beat_gap_wait;
        else if (beat_countdown > 0) beat_countdown--;
      end else begin
        beat_next = (burst_remaining != 0) && !beat_block && rand_percent(beat_percent);
      end
      dlt_seq_burst_busy <= (burst_remaining != 0);
      phy_beat           <= beat_next;
      dlt_seq_beat       <= phy_beat;
      burst_last_beat    <= beat_next && (burst_remaining == 1);

      // PHY
      if (phy_flush) begin
        phy_busy_cycles = 0;
      end else if (phy_cmd_valid && phy_cmd_ready) begin
        if (phy_cmd_entry.kind == PhyWaitRb) phy_busy_cycles = wait_rb_cycles;
        else if (phy_cmd_entry.kind == PhyWait) phy_busy_cycles = rand_below(3);
      end else if (phy_busy_cycles > 0) begin
        phy_busy_cycles--;
      end
      if (phy_cmd_valid && !phy_cmd_ready && !phy_flush) refused_run++;
      else refused_run = 0;
      phy_cmd_ready <= !ready_block && (phy_busy_cycles == 0) &&
          ((burst_remaining == 0) || (beat_next && burst_remaining == 1)) &&
          (refused_run >= refuse_cycles) && rand_percent(
          ready_percent
      );

      // Credit
      if (credit_block || seq_dlt_dout_start || sweep_unit_stop) begin
        dlt_seq_credit <= 1'b0;
        credit_wait = rand_below(credit_delay + 1);
      end else if (!dlt_seq_credit) begin
        if (credit_wait == 0) dlt_seq_credit <= 1'b1;
        else credit_wait--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  seq_model          model = new();
  expect_t           expected              [ $];
  seq_req_t          current_req;
  read_ctx_t         ctx_expected;
  int                ctx_from;
  int                cycle;
  int                cycles_since_reset;
  int                request_count;
  int                accept_cycle;

  // Previous-cycle state
  bit                prev_valid;
  bit                prev_ready;
  bit                prev_stop;
  phy_entry_t        prev_entry;
  bit                expect_valid_next;
  bit                hold_candidate;
  bit                read_pending;
  logic       [31:0] read_expected;
  int                pulse_expected;

  // Watchdog model
  longint            watchdog_count;
  longint            watchdog_count_max;
  bit                watchdog_fired;

  // Counters
  int                kind_count            [16];
  int                entries_checked;
  int                timeouts_seen;
  int                restore_timeouts_seen;
  int                dout_holds_seen;
  int                flushes_seen;
  int                waiting_at_last_beat;
  int                last_beats;

  // Entries taken while logging
  bit                log_fired;
  phy_entry_t        fired_log             [ $];

  function automatic string entry_text(logic [20:0] entry);
    return $sformatf("kind %0d target %0d arg %04h", entry[20:18], entry[17:16], entry[15:0]);
  endfunction

  task automatic fail(string message);
    $display("FAIL seq cycle %0d: %s", cycle, message);
    $fatal(1, message);
  endtask

  always @(negedge rst_n) begin
    model.reset();
    expected.delete();
    ctx_expected       = '0;
    ctx_from           = 0;
    prev_valid         = 0;
    prev_stop          = 0;
    expect_valid_next  = 0;
    hold_candidate     = 0;
    read_pending       = 0;
    pulse_expected     = 0;
    watchdog_count     = 0;
    watchdog_count_max = 0;
    watchdog_fired     = 0;
    cycles_since_reset = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) fail("testbench cycle limit reached");
    if (!rst_n) begin
      if (!phy_flush || phy_cmd_valid) fail("flush low or entry valid in reset");
      if (seq_sweep_timeout || seq_sweep_restore_timeout || seq_regs_busy)
        fail("status active in reset");
    end else begin
      check_cycle();
      cycles_since_reset++;
    end
  end

  task automatic check_cycle();
    bit fire;
    bit stop;
    bit stall;
    bit restart;
    expect_t item;
    fire = phy_cmd_valid && phy_cmd_ready;
    stop = sweep_unit_stop;

    // Flush, first cycle after reset or after a stop
    if (cycles_since_reset == 0 || prev_stop) begin
      if (!phy_flush || phy_cmd_valid) fail("flush cycle without flush or with valid");
      if (prev_stop) flushes_seen++;
    end else if (phy_flush) begin
      fail("flush outside reset and stop");
    end

    // Status levels
    if (cycles_since_reset > 0) begin
      if (seq_sweep_req_ready != (expected.size() == 0 && !phy_cmd_valid))
        fail($sformatf(
             "ready %0d with %0d entries outstanding", seq_sweep_req_ready, expected.size()));
    end
    if (seq_sweep_idle != (cycles_since_reset == 0 || seq_sweep_req_ready))
      fail("idle differs from ready");
    if (seq_regs_busy == seq_sweep_idle) fail("busy differs from not idle");

    // Presented entry held until taken
    if (prev_valid && !prev_ready && !prev_stop) begin
      if (!phy_cmd_valid || phy_cmd_entry != prev_entry) fail("presented entry changed");
    end
    if (expect_valid_next && !phy_cmd_valid) fail("bubble after a transfer");

    // DOUT rules
    if (phy_cmd_valid && phy_cmd_entry.kind == PhyDout) begin
      if (!dlt_seq_credit) fail("DOUT presented without credit");
      if (cycle < accept_cycle + 2) fail("DOUT presented within two cycles of acceptance");
    end
    if (seq_dlt_dout_start != (fire && phy_cmd_entry.kind == PhyDout && !stop))
      fail("dout_start differs from the DOUT transfer");
    if (seq_regs_dout_hold != (hold_candidate && !phy_cmd_valid))
      fail($sformatf(
           "dout_hold %0d, expected %0d", seq_regs_dout_hold, hold_candidate && !phy_cmd_valid));
    if (seq_regs_dout_hold) dout_holds_seen++;
    if (cycle >= ctx_from && seq_dlt_ctx != ctx_expected) fail("read context differs");

    // Watchdog pulses
    if (seq_sweep_timeout != (pulse_expected == 1) ||
        seq_sweep_restore_timeout != (pulse_expected == 2))
      fail($sformatf(
           "timeout %0d restore timeout %0d, expected code %0d",
           seq_sweep_timeout,
           seq_sweep_restore_timeout,
           pulse_expected
           ));
    if (seq_sweep_timeout) timeouts_seen++;
    if (seq_sweep_restore_timeout) restore_timeouts_seen++;

    // Table readback
    if (seq_regs_table_read_data_valid != read_pending) fail("readback not one cycle later");
    if (read_pending && seq_regs_table_read_data != read_expected)
      fail($sformatf("readback %08h, expected %08h", seq_regs_table_read_data, read_expected));
    read_pending = regs_seq_table_read_valid;
    if (regs_seq_table_read_valid) begin
      read_expected = model.read(
          int'(regs_seq_table_read.table_sel),
          int'(regs_seq_table_read.index),
          int'(regs_seq_table_read.word)
      );
    end
    check_level_entry();

    // Pending restore against the model
    if (u_dut.pending_q.valid != model.pending.valid ||
        (model.pending.valid && (int'(u_dut.pending_q.target) != model.pending.target ||
                                 int'(u_dut.pending_q.mode) != model.pending.mode ||
                                 int'(u_dut.pending_q.level_entry) != model.pending.level)))
      fail("pending restore differs from the model");
    if (seq_regs_restore_pending != u_dut.pending_q.valid)
      fail("pending restore output differs from the restore held");

    // Watchdog model, pulse one cycle after the count reaches the limit. A
    // stalled cycle has an entry refused, or the burst outstanding and no beat.
    stall = (phy_cmd_valid && !phy_cmd_ready) || dlt_seq_burst_busy;
    restart = fire || phy_beat;
    pulse_expected = 0;
    if (stop || restart || regs_seq_watchdog == 0) begin
      watchdog_count = 0;
      watchdog_fired = 0;
    end else if (stall) begin
      watchdog_count++;
      if (watchdog_count > watchdog_count_max) watchdog_count_max = watchdog_count;
      if (regs_seq_watchdog != 0 && !watchdog_fired &&
          watchdog_count >= longint'(regs_seq_watchdog)) begin
        watchdog_fired = 1;
        if (!dlt_seq_burst_busy && expected.size() > 0 && expected[0].restore) pulse_expected = 2;
        else pulse_expected = 1;
      end
    end

    // Transfer
    if (fire) begin
      if (expected.size() == 0) fail($sformatf("unexpected entry %s", entry_text(phy_cmd_entry)));
      item = expected.pop_front();
      if (phy_cmd_entry != item.entry)
        fail($sformatf("entry %s, expected %s", entry_text(phy_cmd_entry), entry_text(item.entry)));
      model.accepted(item, current_req);
      kind_count[int'(phy_cmd_entry.kind)]++;
      if (log_fired) fired_log.push_back(phy_cmd_entry);
      if ($test$plusargs("trace")) $display("%0d fire %s", cycle, entry_text(phy_cmd_entry));
      entries_checked++;
    end

    // Next-cycle expectations
    expect_valid_next = 0;
    hold_candidate = 0;
    if (!stop && expected.size() > 0 && cycle > accept_cycle) begin
      if (expected[0].entry[20:18] != 3'(PhyKindDout)) begin
        expect_valid_next = fire;
      end else if (fire || !phy_cmd_valid) begin
        hold_candidate = !(dlt_seq_credit && cycle >= accept_cycle + 2 &&
                           !(fire && phy_cmd_entry.kind == PhyDout));
        expect_valid_next = !hold_candidate;
      end
    end

    if (stop) expected.delete();

    // Acceptance of a request
    if (sweep_seq_req_valid && seq_sweep_req_ready && !stop) begin
      if (expected.size() != 0) fail("request accepted with entries outstanding");
      current_req  = sweep_seq_req;
      accept_cycle = cycle;
      request_count++;
      model.expand(sweep_seq_req, request_count, expected);
      if (sweep_seq_req.op == SeqOpRead) begin
        ctx_expected = sweep_seq_req.ctx;
        ctx_from     = cycle + 1;
      end
    end

    // Table writes take effect after this edge
    if (regs_seq_table_write_valid) begin
      if ($test$plusargs("trace")) $display("%0d write %p", cycle, regs_seq_table_write);
      model.write(int'(regs_seq_table_write.table_sel), int'(regs_seq_table_write.index),
                  int'(regs_seq_table_write.word), regs_seq_table_write.data);
    end

    // A discard drops the pending restore after this edge
    if (regs_seq_restore_discard) model.pending.valid = 0;

    // Burst end with the next entry waiting
    if (phy_beat && burst_last_beat) begin
      last_beats++;
      if (phy_cmd_valid) waiting_at_last_beat++;
    end

    prev_valid = phy_cmd_valid;
    prev_ready = phy_cmd_ready;
    prev_stop  = stop;
    prev_entry = phy_cmd_entry;
  endtask

  // Combinational level lookup, fields against the register words
  task automatic check_level_entry();
    logic [31:0] word0;
    logic [31:0] word1;
    level_entry_t entry;
    entry = seq_sweep_level_entry;
    word0 = model.read(0, int'(sweep_seq_level_select), 0);
    word1 = model.read(0, int'(sweep_seq_level_select), 1);
    if (entry.change_start != word0[6:0] || entry.read_start != word0[14:8] ||
        entry.encoding != word0[17:16] || entry.field_width != word0[23:20] ||
        entry.bit_pos != word0[26:24] || entry.polarity != word0[31] ||
        entry.const_bits != word1[7:0] || entry.min_offset != word1[15:8] ||
        entry.max_offset != word1[23:16])
      fail($sformatf("level entry %0d differs from the table", sweep_seq_level_select));
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  // Inputs change just after the clock edge, so every sampled value is stable
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle_inputs();
    regs_seq_table_write_valid = 1'b0;
    regs_seq_table_write       = '0;
    regs_seq_table_read_valid  = 1'b0;
    regs_seq_table_read        = '0;
    sweep_seq_req_valid        = 1'b0;
    sweep_seq_req              = '0;
    sweep_unit_stop            = 1'b0;
    regs_seq_restore_discard   = 1'b0;
  endtask

  task automatic write_table(table_sel_e table_sel, int index, int word, logic [31:0] data);
    regs_seq_table_write_valid = 1'b1;
    regs_seq_table_write = '{
        table_sel: table_sel,
        index: 7'(index),
        word: 1'(word),
        data: data
    };
    step();
    regs_seq_table_write_valid = 1'b0;
  endtask

  task automatic read_table(table_sel_e table_sel, int index, int word);
    regs_seq_table_read_valid = 1'b1;
    regs_seq_table_read = '{
        table_sel: table_sel,
        index: 7'(index),
        word: 1'(word),
        data: 32'(rand_word())
    };
    step();
    regs_seq_table_read_valid = 1'b0;
  endtask

  task automatic write_template(int index, int kind, int arg);
    write_table(TableTemplate, index, 0, 32'((kind << 12) | (arg & 'hFFF)));
  endtask

  task automatic write_level(int index, int change_start, int read_start, int encoding, int width,
                             int position, int polarity, int constant, int min_offset,
                             int max_offset);
    write_table(TableLevel, index, 0,
                32'(change_start | (read_start << 8) | (encoding << 16) |
                                          (width << 20) | (position << 24) | (polarity << 31)));
    write_table(TableLevel, index, 1,
                32'((constant & 'hFF) | ((min_offset & 'hFF) << 8) | ((max_offset & 'hFF) << 16)));
  endtask

  task automatic write_mode(int mode, int start_start, int end_start);
    write_table(TableMode, mode, 0, 32'(start_start | (end_start << 8)));
  endtask

  task automatic write_sequence(int start, int kinds[$], int args[$]);
    foreach (kinds[i]) write_template((start + i) % 128, kinds[i], args[i]);
  endtask

  function automatic seq_req_t make_req(seq_op_e op, int target, int mode, int level_entry,
                                        int level, bit change_level, int page_beats);
    seq_req_t req;
    logic [127:0] context_bits;
    req = '0;
    req.op = op;
    req.target = 2'(target);
    req.mode = cell_mode_e'(mode);
    req.level_entry = 5'(level_entry);
    req.level = 8'(level);
    req.change_level = change_level;
    // Restores use offset 0, whatever else the request carries
    if (op != SeqOpRead) begin
      req.level = 8'(rand_word());
      req.change_level = 1'(rand_word());
    end
    req.row = 24'(rand_word());
    req.column = 16'(rand_word());
    context_bits = {rand_word(), rand_word(), rand_word(), rand_word()};
    req.ctx = context_bits[$bits(read_ctx_t)-1:0];
    req.ctx.page_beats = 12'(page_beats);
    return req;
  endfunction

  // Present a request and wait for its transfer
  task automatic send_req(seq_req_t req);
    int waited;
    sweep_seq_req_valid = 1'b1;
    sweep_seq_req       = req;
    waited              = 0;
    while (!seq_sweep_req_ready) begin
      step();
      if (++waited > WaitLimit) fail("request never accepted");
    end
    step();
    sweep_seq_req_valid = 1'b0;
  endtask

  // Wait until every entry of the request has been taken
  task automatic wait_done();
    int waited;
    waited = 0;
    while (!seq_sweep_req_ready) begin
      step();
      if (++waited > WaitLimit) fail("request never completed");
    end
  endtask

  task automatic run_req(seq_req_t req);
    send_req(req);
    wait_done();
  endtask

  // Returns in the cycle after the flush
  task automatic stop_unit();
    sweep_unit_stop = 1'b1;
    step();
    sweep_unit_stop = 1'b0;
    if (!phy_flush || phy_cmd_valid || !seq_sweep_idle) fail("no flush after the stop");
    step();
  endtask

  task automatic wait_pending();
    int waited;
    waited = 0;
    while (!seq_regs_restore_pending) begin
      step();
      if (++waited > WaitLimit) fail("restore never pending");
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  task automatic wait_for_pulse(output bit seen);
    int waited;
    seen   = 0;
    waited = 0;
    while (!seen && waited < WaitLimit) begin
      step();
      waited++;
      seen = seq_sweep_timeout || seq_sweep_restore_timeout;
    end
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  task automatic expect_true(bit condition, string message);
    if (!condition) fail(message);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    for (int i = 0; i < LevelCount; i++) begin
      read_table(TableLevel, i, 0);
      read_table(TableLevel, i, 1);
    end
    for (int i = 0; i < ModeTableCount; i++) read_table(TableMode, i, 0);
    for (int i = 0; i < TemplateCount; i++) read_table(TableTemplate, i, 0);
    wait_cycles(2);
    expect_true(seq_sweep_idle && seq_sweep_req_ready && !seq_regs_busy, "not idle after reset");
    // Every template is empty, so no request emits an entry
    run_req(make_req(SeqOpStart, 1, 2, 0, 0, 0, 4));
    run_req(make_req(SeqOpRead, 1, 2, 5, -7, 1, 4));
    run_req(make_req(SeqOpEnd, 1, 2, 5, 0, 0, 4));
    expect_true(entries_checked == 0, "entry from empty tables");
  endtask

  task automatic test_encoder();
    int checked;
    checked = 0;
    for (int encoding = 0; encoding < 4; encoding++) begin
      for (int width = 1; width <= 8; width++) begin
        for (int position = 0; position < 8; position++) begin
          for (int offset = -128; offset < 128; offset++) begin
            int constant;
            int want;
            constant         = rand_below(256);
            encode_offset_in = 8'(offset);
            encode_encoding  = encoding_e'(encoding);
            encode_width     = 4'(width);
            encode_position  = 3'(position);
            encode_constant  = 8'(constant);
            #1;
            want = encode_offset(offset, (encoding == 3) ? 0 : encoding, width, position, constant);
            if (int'(encode_byte) != want)
              fail($sformatf(
                   "encode %0d enc %0d width %0d pos %0d const %02h: %02h, want %02h",
                   offset,
                   encoding,
                   width,
                   position,
                   constant,
                   encode_byte,
                   want
                   ));
            checked++;
          end
        end
      end
    end
    $display("encoder: %0d cases", checked);
  endtask

  task automatic test_table_access();
    for (int i = 0; i < LevelCount; i++) begin
      write_table(TableLevel, i, 0, rand_word());
      write_table(TableLevel, i, 1, rand_word());
    end
    for (int i = 0; i < ModeTableCount; i++) write_table(TableMode, i, 0, rand_word());
    for (int i = 0; i < TemplateCount; i++) write_table(TableTemplate, i, 0, rand_word());
    for (int i = 0; i < LevelCount; i++) begin
      read_table(TableLevel, i, 0);
      read_table(TableLevel, i, 1);
    end
    for (int i = 0; i < ModeTableCount; i++) read_table(TableMode, i, 0);
    for (int i = 0; i < TemplateCount; i++) read_table(TableTemplate, i, 0);
    // Indices past the level and mode tables and the unused table code
    for (int i = 0; i < 8; i++) begin
      write_table(TableLevel, LevelCount + rand_below(128 - LevelCount), rand_below(2),
                  rand_word());
      write_table(TableMode, ModeTableCount + rand_below(128 - ModeTableCount), 0, rand_word());
      write_table(table_sel_e'(2'd3), rand_below(128), rand_below(2), rand_word());
      read_table(TableLevel, LevelCount + rand_below(128 - LevelCount), rand_below(2));
      read_table(TableMode, ModeTableCount + rand_below(128 - ModeTableCount), 0);
      read_table(table_sel_e'(2'd3), rand_below(128), rand_below(2));
    end
    for (int i = 0; i < LevelCount; i++) begin
      read_table(TableLevel, i, 0);
      read_table(TableLevel, i, 1);
    end
    for (int i = 0; i < ModeTableCount; i++) read_table(TableMode, i, 0);
    // Back-to-back reads and a write followed at once by its readback
    for (int i = 0; i < 64; i++) begin
      sweep_seq_level_select = 5'(rand_below(LevelEntries));
      if (rand_percent(50)) begin
        write_table(table_sel_e'(rand_below(3)), rand_below(26), rand_below(2), rand_word());
      end
      read_table(table_sel_e'(rand_below(3)), rand_below(26), rand_below(2));
    end
    wait_cycles(2);
  endtask

  // A vendor-like program used by several tests
  //   level 3: change at 40, read at 10, two's complement in bits 7:0
  //   level 5: change at 60, read at 10, sign-magnitude of 5 bits at bit 2
  //   mode 1:  start at 80, end at 90
  task automatic load_vendor_program();
    write_level(3, 40, 10, 0, 8, 0, 0, 'h00, -128, 127);
    write_level(5, 60, 10, 1, 5, 2, 1, 'hA3, -15, 15);
    write_mode(1, 80, 90);
    write_sequence(10,
                   '{
                       KindCmd,
                       KindAddrCol,
                       KindAddrCol,
                       KindAddrRow,
                       KindAddrRow,
                       KindAddrRow,
                       KindAddrRow,
                       KindCmd,
                       KindWaitRb,
                       KindDout,
                       KindEnd
                   },
                   '{'h00, 0, 1, 0, 1, 2, 3, 'h30, 0, 0, 0});
    write_sequence(40,
                   '{
                       KindCmd,
                       KindAddr,
                       KindDinOffset,
                       KindDin,
                       KindDin,
                       KindDin,
                       KindWait,
                       KindWaitRb,
                       KindEnd
                   },
                   '{'hEF, 'h89, 0, 0, 0, 0, 'hABC, 0, 0});
    write_sequence(60,
                   '{KindCmd, KindAddr, KindDin, KindDinOffset, KindTiming, KindWaitRb, KindEnd},
                   '{'hD5, 'h8A, 'h01, 0, 'h5C3, 0, 0});
    write_sequence(80, '{KindCmd, KindWait, KindEnd}, '{'hDA, 'h020, 0});
    write_sequence(90, '{KindCmd, KindWaitRb, KindEnd}, '{'hDF, 0, 0});
  endtask

  task automatic test_template_kinds();
    load_vendor_program();
    run_req(make_req(SeqOpStart, 2, 1, 3, 0, 0, 8));
    run_req(make_req(SeqOpRead, 2, 1, 3, -128, 1, 8));
    run_req(make_req(SeqOpRead, 2, 1, 3, 127, 1, 8));
    run_req(make_req(SeqOpRead, 2, 1, 5, -15, 1, 8));
    run_req(make_req(SeqOpRead, 2, 1, 5, 9, 0, 8));
    run_req(make_req(SeqOpEnd, 2, 1, 5, 0, 0, 8));
    // Reserved kinds end a template
    for (int kind = 11; kind < 16; kind++) begin
      write_sequence(100, '{KindCmd, KindAddr, kind, KindCmd}, '{kind, 'h11, 0, 'h77});
      write_mode(3, 100, 127);
      run_req(make_req(SeqOpStart, 0, 3, 0, 0, 0, 8));
    end
    // Unknown op emits nothing
    run_req(make_req(seq_op_e'(2'd3), 0, 3, 0, 0, 0, 8));
    for (int kind = PhyKindCmd; kind <= PhyKindTiming; kind++) begin
      if (kind_count[kind] == 0) fail($sformatf("PHY kind %0d not seen", kind));
    end
  endtask

  task automatic test_wrap_and_limit();
    int start_count;
    // Wrap from 127 to 0
    write_sequence(125, '{KindCmd, KindCmd, KindCmd, KindAddr, KindDin, KindEnd},
                   '{1, 2, 3, 4, 5, 0});
    write_mode(2, 125, 2);
    start_count = entries_checked;
    run_req(make_req(SeqOpStart, 3, 2, 0, 0, 0, 8));
    expect_true(entries_checked - start_count == 5, "wrapped template length");
    // No END anywhere: every walk stops after 128 entries
    for (int i = 0; i < TemplateCount; i++) write_template(i, KindCmd, i);
    write_mode(2, 77, 3);
    write_level(7, 20, 99, 2, 4, 4, 0, 'h0F, -8, 7);
    start_count = entries_checked;
    run_req(make_req(SeqOpStart, 3, 2, 7, 0, 0, 8));
    expect_true(entries_checked - start_count == 128, "start template without END");
    start_count = entries_checked;
    run_req(make_req(SeqOpRead, 3, 2, 7, 5, 1, 8));
    expect_true(entries_checked - start_count == 256, "read with level change without END");
    start_count = entries_checked;
    run_req(make_req(SeqOpEnd, 3, 2, 7, 0, 0, 8));
    expect_true(entries_checked - start_count == 256, "restore without END");
    for (int i = 0; i < TemplateCount; i++) write_template(i, KindEnd, 0);
  endtask

  task automatic test_credit();
    int start_count;
    load_vendor_program();
    // Page read of a lone DOUT, credit left high between reads
    write_sequence(110, '{KindDout, KindEnd}, '{0, 0});
    write_level(9, 40, 110, 0, 8, 0, 0, 'h00, -128, 127);
    credit_delay = 0;
    for (int i = 0; i < 6; i++) run_req(make_req(SeqOpRead, 1, 1, 9, i, i == 0, 3));
    // Credit withheld while the DOUT is next
    start_count  = dout_holds_seen;
    credit_block = 1;
    send_req(make_req(SeqOpRead, 1, 1, 9, 3, 1, 5));
    wait_cycles(30);
    expect_true(dout_holds_seen - start_count >= 20, "DOUT wait not counted");
    expect_true(!seq_sweep_req_ready, "request done without credit");
    credit_block = 0;
    wait_done();
    // Random credit delays on the full page read
    credit_delay = 12;
    for (int i = 0; i < 10; i++) run_req(make_req(SeqOpRead, 1, 1, 3, i * 3, 1, 4));
    credit_delay = 0;
  endtask

  task automatic test_back_to_back();
    int before_last;
    int before_waiting;
    load_vendor_program();
    ready_percent  = 100;
    wait_rb_cycles = 4;
    beat_percent   = 100;
    before_last    = last_beats;
    before_waiting = waiting_at_last_beat;
    run_req(make_req(SeqOpStart, 0, 1, 3, 0, 0, 24));
    for (int i = 0; i < 8; i++) send_req(make_req(SeqOpRead, 0, 1, 3, i - 4, 1, 24));
    wait_done();
    send_req(make_req(SeqOpEnd, 0, 1, 3, 0, 0, 24));
    wait_done();
    wait_cycles(40);
    expect_true(last_beats - before_last == 8, "burst count");
    expect_true(waiting_at_last_beat - before_waiting == 8, "next entry not waiting at burst end");
    wait_rb_cycles = 0;
  endtask

  task automatic test_stop_at_dout();
    seq_req_t req;
    int waited;
    load_vendor_program();
    wait_rb_cycles = 200;
    run_req(make_req(SeqOpStart, 2, 1, 3, 0, 0, 8));
    req = make_req(SeqOpRead, 2, 1, 3, 10, 1, 8);
    send_req(req);
    waited = 0;
    while (!(phy_cmd_valid && phy_cmd_entry.kind == PhyDout)) begin
      step();
      if (++waited > WaitLimit) fail("DOUT never presented");
    end
    wait_cycles(3);
    expect_true(phy_cmd_valid && !phy_cmd_ready, "DOUT not waiting behind WAIT_RB");
    stop_unit();
    expect_true(seq_sweep_idle && !phy_cmd_valid && !phy_flush, "not idle after the flush");
    wait_rb_cycles = 0;
    wait_cycles(2);
  endtask

  task automatic test_pending_restore();
    int start_count;
    int discard_count;
    load_vendor_program();
    // Nothing pending: start template only
    run_req(make_req(SeqOpEnd, 0, 1, 3, 0, 0, 8));
    expect_true(!model.pending.valid, "pending after end");
    start_count = entries_checked;
    run_req(make_req(SeqOpStart, 0, 1, 3, 0, 0, 8));
    expect_true(entries_checked - start_count == 2, "start with nothing pending");

    // Level change, then a stop: the next start runs the restore first
    send_req(make_req(SeqOpRead, 1, 1, 5, -9, 1, 8));
    wait_cycles(3);
    stop_unit();
    expect_true(model.pending.valid && model.pending.level == 5, "pending not set");
    start_count = entries_checked;
    run_req(make_req(SeqOpStart, 3, 0, 0, 0, 0, 8));
    expect_true(entries_checked - start_count == 6 + 2, "restore before start");
    expect_true(!model.pending.valid, "restore left pending");

    // Stops before any level change leave an earlier restore intact
    send_req(make_req(SeqOpRead, 1, 1, 3, 14, 1, 8));
    wait_cycles(2);
    stop_unit();
    expect_true(model.pending.valid && model.pending.level == 3, "pending not set");
    send_req(make_req(SeqOpRead, 2, 1, 5, 4, 0, 8));
    wait_cycles(4);
    stop_unit();
    expect_true(model.pending.valid && model.pending.level == 3 && model.pending.target == 1,
                "read without level change touched the pending restore");
    // A stop inside the restore keeps it pending
    ready_percent = 30;
    send_req(make_req(SeqOpStart, 2, 1, 3, 0, 0, 8));
    wait_cycles(3);
    stop_unit();
    ready_percent = 100;
    expect_true(model.pending.valid && model.pending.level == 3, "stopped restore cleared");
    run_req(make_req(SeqOpStart, 2, 1, 3, 0, 0, 8));
    expect_true(!model.pending.valid, "restore left pending");

    // A discard drops a pending restore, and the next start runs only its own template
    send_req(make_req(SeqOpRead, 1, 1, 5, -9, 1, 8));
    wait_cycles(3);
    stop_unit();
    expect_true(model.pending.valid && seq_regs_restore_pending, "pending not set");
    regs_seq_restore_discard = 1'b1;
    step();
    regs_seq_restore_discard = 1'b0;
    step();
    expect_true(!model.pending.valid && !seq_regs_restore_pending, "discard left it pending");
    start_count = entries_checked;
    run_req(make_req(SeqOpStart, 3, 0, 0, 0, 0, 8));
    discard_count = entries_checked - start_count;
    start_count   = entries_checked;
    run_req(make_req(SeqOpStart, 3, 0, 0, 0, 0, 8));
    expect_true(discard_count == entries_checked - start_count, $sformatf(
                "start after a discard ran %0d entries, a plain start %0d",
                discard_count,
                entries_checked - start_count
                ));

    // A full job ends with the restore and leaves nothing pending
    run_req(make_req(SeqOpRead, 2, 1, 3, 30, 1, 8));
    expect_true(model.pending.valid, "pending not set by the job");
    run_req(make_req(SeqOpRead, 2, 1, 3, 31, 1, 8));
    run_req(make_req(SeqOpEnd, 2, 1, 3, 0, 0, 8));
    expect_true(!model.pending.valid, "end left the restore pending");

    // Empty restore templates clear the restore at once
    run_req(make_req(SeqOpRead, 2, 1, 3, 30, 1, 8));
    write_level(3, 120, 10, 0, 8, 0, 0, 'h00, -128, 127);
    write_mode(1, 80, 121);
    write_template(120, KindEnd, 0);
    write_template(121, KindEnd, 0);
    run_req(make_req(SeqOpStart, 2, 1, 3, 0, 0, 8));
    expect_true(!model.pending.valid, "empty restore left pending");
    load_vendor_program();
  endtask

  task automatic test_watchdog();
    bit seen;
    int start_count;
    load_vendor_program();
    regs_seq_watchdog = Watchdog;
    write_sequence(100, '{KindCmd, KindWaitRb, KindCmd, KindEnd}, '{'h70, 0, 'h71, 0});
    write_mode(3, 100, 90);
    write_mode(2, 105, 90);
    write_sequence(105, '{KindCmd, KindDout, KindEnd}, '{'h72, 0, 0});

    // Die stays busy after WAIT_RB
    start_count = timeouts_seen;
    wait_rb_cycles = 100;
    send_req(make_req(SeqOpStart, 0, 3, 0, 0, 0, 8));
    wait_for_pulse(seen);
    wait_cycles(2);
    stop_unit();
    expect_true(seen && timeouts_seen == start_count + 1, "no timeout on WAIT_RB");
    wait_rb_cycles = 0;

    // Entry never taken, one pulse only
    start_count = timeouts_seen;
    ready_block = 1;
    send_req(make_req(SeqOpStart, 0, 3, 0, 0, 0, 8));
    wait_cycles(4 * Watchdog);
    expect_true(timeouts_seen == start_count + 1, "presented entry timeout count");
    stop_unit();
    ready_block = 0;

    // Watchdog disabled
    regs_seq_watchdog = 0;
    ready_block = 1;
    send_req(make_req(SeqOpStart, 0, 3, 0, 0, 0, 8));
    wait_cycles(4 * Watchdog);
    expect_true(timeouts_seen == start_count + 1, "timeout while disabled");
    stop_unit();
    ready_block = 0;
    regs_seq_watchdog = Watchdog;

    // Burst without beats, with the restore waiting behind it
    start_count = timeouts_seen;
    beat_block = 1;
    run_req(make_req(SeqOpRead, 1, 2, 3, 7, 1, 8));
    send_req(make_req(SeqOpEnd, 1, 2, 3, 0, 0, 8));
    wait_for_pulse(seen);
    stop_unit();
    expect_true(seen && timeouts_seen == start_count + 1 && restore_timeouts_seen == 0,
                "burst stall not a job timeout");
    beat_block = 0;
    expect_true(model.pending.valid, "pending lost after burst stall");

    // Restore of SeqOpStart stalls
    start_count = restore_timeouts_seen;
    ready_block = 1;
    send_req(make_req(SeqOpStart, 0, 3, 0, 0, 0, 8));
    wait_for_pulse(seen);
    stop_unit();
    expect_true(seen && restore_timeouts_seen == start_count + 1, "no restore timeout at start");
    ready_block = 0;
    expect_true(model.pending.valid, "timed-out restore not pending");
    run_req(make_req(SeqOpStart, 0, 3, 0, 0, 0, 8));
    expect_true(!model.pending.valid, "restore not run after the timeout");

    // Restore of SeqOpEnd stalls on WAIT_RB
    run_req(make_req(SeqOpRead, 1, 1, 5, 3, 1, 4));
    wait_cycles(20);
    start_count = restore_timeouts_seen;
    wait_rb_cycles = 100;
    send_req(make_req(SeqOpEnd, 1, 1, 5, 0, 0, 4));
    wait_for_pulse(seen);
    stop_unit();
    expect_true(seen && restore_timeouts_seen == start_count + 1, "no restore timeout at end");
    wait_rb_cycles = 0;
    regs_seq_watchdog = 0;
    wait_cycles(4);
  endtask

  // Offset byte of a start template after a pending restore
  //   level 0: change at 20, read at 30, offset binary in bits 7:0, offset 0 is 0x80
  //   level 2: change at 20, read at 30, two's complement in bits 7:0, offset 0 is 0x00
  //   mode 0:  start at 40, end at 45
  //   mode 1:  start at 50 (CMD 0xDB, DIN_OFFSET), end at 45
  task automatic restore_then_start(int restore_level, int job_level, int restore_byte,
                                    int job_byte);
    phy_entry_t din_restore[$];
    phy_entry_t din_start  [$];
    regs_seq_restore_discard = 1'b1;
    step();
    regs_seq_restore_discard = 1'b0;
    run_req(make_req(SeqOpStart, 1, 0, restore_level, 0, 0, 4));

    // Aborted after the first entry of its level change
    send_req(make_req(SeqOpRead, 1, 0, restore_level, -5, 1, 4));
    wait_pending();
    stop_unit();
    expect_true(model.pending.valid && model.pending.level == restore_level,
                "restore not pending after the stop");

    fired_log.delete();
    log_fired = 1;
    run_req(make_req(SeqOpStart, 2, 1, job_level, 0, 0, 4));
    log_fired = 0;
    expect_true(!seq_regs_restore_pending, "restore left pending");
    foreach (fired_log[i]) begin
      if (fired_log[i].kind == PhyDin) begin
        if (fired_log[i].target == 2'd1) din_restore.push_back(fired_log[i]);
        else din_start.push_back(fired_log[i]);
      end
    end
    expect_true(din_restore.size() == 2 && din_start.size() == 1, $sformatf(
                "%0d restore and %0d start DIN entries", din_restore.size(), din_start.size()));
    foreach (din_restore[i]) begin
      expect_true(int'(din_restore[i].arg) == restore_byte, $sformatf(
                  "restore DIN %02h, expected %02h", din_restore[i].arg, restore_byte));
    end
    expect_true(
        int'(din_start[0].arg) == job_byte, $sformatf(
        "start template DIN %02h, expected %02h of the job level", din_start[0].arg, job_byte));
  endtask

  task automatic test_restore_encoding();
    write_level(0, 20, 30, 2, 8, 0, 0, 'h00, -128, 127);
    write_level(2, 20, 30, 0, 8, 0, 0, 'h00, -128, 127);
    write_mode(0, 40, 45);
    write_mode(1, 50, 45);
    write_sequence(20, '{KindCmd, KindAddr, KindDinOffset, KindWaitRb, KindEnd},
                   '{'hEF, 'h89, 0, 0, 0});
    write_sequence(30, '{KindCmd, KindDout, KindEnd}, '{'h00, 0, 0});
    write_sequence(40, '{KindCmd, KindEnd}, '{'hD0, 0});
    write_sequence(45, '{KindCmd, KindDinOffset, KindEnd}, '{'hDF, 0, 0});
    write_sequence(50, '{KindCmd, KindDinOffset, KindEnd}, '{'hDB, 0, 0});
    restore_then_start(0, 2, 'h80, 'h00);
    restore_then_start(2, 0, 'h00, 'h80);
  endtask

  // Stalled cycles of exactly WATCHDOG - 1 and WATCHDOG, counted from the
  // cycle after a DOUT transfer, between beats and on refused entries
  task automatic watch_read(int level, int beats, bit expire, string what);
    bit seen;
    int start_count;
    int restores;
    start_count = timeouts_seen;
    restores = restore_timeouts_seen;
    watchdog_count_max = 0;
    send_req(make_req(SeqOpRead, 1, 1, level, 0, 0, beats));
    if (expire) begin
      wait_for_pulse(seen);
      stop_unit();
      expect_true(seen && timeouts_seen == start_count + 1 && restore_timeouts_seen == restores,
                  $sformatf("%s: no job timeout", what));
      expect_true(watchdog_count_max == Watchdog, $sformatf(
                  "%s: %0d stalled cycles counted", what, watchdog_count_max));
    end else begin
      wait_done();
      wait_cycles((beat_first_wait + refuse_cycles + 1) + (beat_gap_wait + 1) * beats + 4);
      expect_true(!dlt_seq_burst_busy, $sformatf("%s: burst still outstanding", what));
      expect_true(timeouts_seen == start_count, $sformatf("%s: timeout", what));
      expect_true(watchdog_count_max == Watchdog - 1, $sformatf(
                  "%s: %0d stalled cycles counted", what, watchdog_count_max));
    end
  endtask

  task automatic test_watchdog_exact();
    write_sequence(110, '{KindDout, KindEnd}, '{0, 0});
    write_level(9, 40, 110, 0, 8, 0, 0, 'h00, -128, 127);
    write_sequence(114, '{KindCmd, KindCmd, KindCmd, KindEnd}, '{'h61, 'h62, 'h63, 0});
    write_level(10, 40, 114, 0, 8, 0, 0, 'h00, -128, 127);
    regs_seq_watchdog = Watchdog;
    credit_delay = 0;
    beat_paced = 1;

    // First beat of a DOUT
    beat_gap_wait = 0;
    beat_first_wait = Watchdog - 1;
    watch_read(9, 4, 0, "first beat after WATCHDOG - 1 cycles");
    beat_first_wait = Watchdog;
    watch_read(9, 4, 1, "first beat after WATCHDOG cycles");

    // Gaps between beats
    beat_first_wait = 0;
    beat_gap_wait   = Watchdog - 1;
    watch_read(9, 3, 0, "gaps of WATCHDOG - 1 cycles");
    beat_gap_wait = Watchdog;
    watch_read(9, 3, 1, "gap of WATCHDOG cycles");
    beat_first_wait = Watchdog - 1;
    beat_gap_wait   = Watchdog - 1;
    watch_read(9, 3, 0, "first beat and gaps after WATCHDOG - 1 cycles");

    // Refused entries
    beat_first_wait = 0;
    beat_gap_wait   = 0;
    refuse_cycles   = Watchdog - 1;
    watch_read(10, 4, 0, "entries refused for WATCHDOG - 1 cycles");
    refuse_cycles = Watchdog;
    watch_read(10, 4, 1, "entry refused for WATCHDOG cycles");
    refuse_cycles = 0;

    beat_paced = 0;
    regs_seq_watchdog = 0;
    wait_cycles(4);
  endtask

  // A random vendor program with every kind
  task automatic load_random_program();
    int position;
    position = 0;
    for (int i = 0; i < LevelEntries; i++) begin
      int width;
      width = 1 + rand_below(8);
      write_level(i, rand_below(128), rand_below(128), rand_below(4), width, rand_below(8),
                  rand_below(2), rand_below(256), -128, 127);
    end
    for (int mode = 0; mode < 4; mode++) write_mode(mode, rand_below(128), rand_below(128));
    for (int i = 0; i < TemplateCount; i++) begin
      int kind;
      if (rand_percent(15)) kind = rand_percent(20) ? 11 + rand_below(5) : KindEnd;
      else if (rand_percent(10)) kind = KindDout;
      else kind = 1 + rand_below(KindTiming);
      write_template(i, kind, rand_below(4096));
    end
  endtask

  task automatic random_job(int job);
    int reads;
    int target;
    int mode;
    int level;
    bit stopped;
    int pulses;
    int waited;
    seq_req_t req;
    pulses  = timeouts_seen + restore_timeouts_seen;
    sweep_seq_level_select = 5'(rand_below(LevelEntries));
    target  = rand_below(4);
    mode    = rand_below(4);
    level   = rand_below(LevelEntries);
    reads   = 1 + rand_below(5);
    stopped = 0;
    for (int phase = 0; phase <= reads + 1 && !stopped; phase++) begin
      if (phase == 0) req = make_req(SeqOpStart, target, mode, level, 0, 0, 1 + rand_below(12));
      else if (phase <= reads)
        req = make_req(
            SeqOpRead,
            target,
            mode,
            level,
            rand_below(
                256
            ) - 128,
            phase == 1 || rand_percent(
                50
            ),
            1 + rand_below(
                12)
        );
      else req = make_req(SeqOpEnd, target, mode, level, 0, 0, 1 + rand_below(12));
      send_req(req);
      // Wait for the request, answering a timeout or aborting at random
      waited = 0;
      while (!stopped && !seq_sweep_req_ready) begin
        if (timeouts_seen + restore_timeouts_seen != pulses || rand_below(1000) < 2) begin
          wait_cycles(rand_below(3));
          stop_unit();
          stopped = 1;
        end else begin
          step();
          if (++waited > WaitLimit) fail("random request never completed");
        end
      end
      wait_cycles(rand_percent(70) ? 0 : rand_below(4));
    end
  endtask

  task automatic test_random();
    int jobs;
    int stops;
    int pulses;
    jobs   = 0;
    stops  = flushes_seen;
    pulses = timeouts_seen + restore_timeouts_seen;
    for (int round = 0; round < RandomRounds; round++) begin
      load_random_program();
      ready_percent     = 20 + rand_below(81);
      beat_percent      = 30 + rand_below(71);
      credit_delay      = rand_below(20);
      regs_seq_watchdog = (round % 3 == 0) ? 0 : 6 + rand_below(25);
      for (int job = 0; job < RandomJobs / RandomRounds; job++) begin
        // Now and then a die that never gets ready or a burst that stops
        wait_rb_cycles = rand_percent(4) ? 1000 : rand_below(12);
        beat_block     = rand_percent(4);
        random_job(job);
        beat_block = 0;
        jobs++;
        wait_cycles(rand_percent(50) ? 0 : 20);
      end
    end
    ready_percent     = 100;
    wait_rb_cycles    = 0;
    beat_percent      = 100;
    credit_delay      = 0;
    regs_seq_watchdog = 0;
    wait_cycles(30);
    $display("random: %0d jobs, %0d stops, %0d watchdog pulses", jobs, flushes_seen - stops,
             timeouts_seen + restore_timeouts_seen - pulses);
    expect_true(flushes_seen - stops > jobs / 10, "few stops in random traffic");
    expect_true(timeouts_seen + restore_timeouts_seen - pulses > jobs / 20,
                "few timeouts in random traffic");
  endtask

  task automatic test_reset_in_traffic();
    int start_count;
    load_vendor_program();
    ready_percent = 40;
    run_req(make_req(SeqOpStart, 1, 1, 3, 0, 0, 8));
    send_req(make_req(SeqOpRead, 1, 1, 3, 20, 1, 8));
    wait_cycles(4);
    expect_true(phy_cmd_valid || !seq_sweep_req_ready, "request not in progress at reset");
    apply_reset(3);
    // Write in the first cycle after reset
    write_template(0, KindCmd, 'h5A);
    write_mode(0, 0, 1);
    read_table(TableTemplate, 0, 0);
    start_count = entries_checked;
    run_req(make_req(SeqOpStart, 1, 0, 3, 0, 0, 8));
    expect_true(entries_checked - start_count == 1, "restore survived the reset");
    ready_percent = 100;
  endtask

  initial begin
    #1 rst_n = 1'b0;
    idle_inputs();
    regs_seq_watchdog      = 0;
    sweep_seq_level_select = '0;
    encode_offset_in       = '0;
    encode_encoding        = EncTwos;
    encode_width           = 4'd1;
    encode_position        = '0;
    encode_constant        = '0;
    repeat (4) step();
    rst_n = 1'b1;
    step();

    test_reset_values();
    test_encoder();
    test_table_access();
    apply_reset(2);
    test_template_kinds();
    test_wrap_and_limit();
    test_credit();
    test_back_to_back();
    test_stop_at_dout();
    test_pending_restore();
    test_restore_encoding();
    test_watchdog();
    test_watchdog_exact();
    test_random();
    test_reset_in_traffic();
    wait_cycles(10);

    $display("entries %0d, timeouts %0d, restore timeouts %0d, DOUT holds %0d, flushes %0d",
             entries_checked, timeouts_seen, restore_timeouts_seen, dout_holds_seen, flushes_seen);
    $display("PASS seq");
    $finish;
  end

endmodule
