// =============================================================================
// tb_hist.sv
// Unit testbench of the histogram RAM
// =============================================================================

module tb_hist;
  import ryg_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h5EED_0017;
  localparam int unsigned Bins = BinCount + 1;
  localparam int unsigned Contexts = 2;
  localparam longint unsigned CountMax = 64'hFFFF_FFFF;
  localparam longint unsigned AddMax = (64'd1 << CellCountBits) - 1;
  localparam int unsigned WatchdogCycles = 300_000;
  localparam int unsigned ClearCyclesMax = BinCount + 64;
  localparam int unsigned StreamOutstanding = 4;
  localparam int unsigned RegsReadyCyclesMax = 2;
  localparam int unsigned RegsDataCyclesMax = 5;
  localparam longint HistoryLag = 16;
  localparam longint Open = 64'sh7FFF_FFFF_FFFF_FFFF;
  localparam longint ClearPending = 64'sh7FFF_FFFF_FFFF_FFFE;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "tb_hist: watchdog expired at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              sweep_unit_stop = 1'b0;
  logic                              regs_engine_abort = 1'b0;
  logic                              sweep_hist_acquire = 1'b0;
  logic                              sweep_hist_hold = 1'b0;
  logic                              hist_sweep_set_ready;
  logic                              hist_sweep_set_index;
  logic                              hist_sweep_set_owned;
  logic                              sweep_hist_drain = 1'b0;
  logic                              hist_sweep_update_idle;
  logic                              hist_sweep_saturated;
  logic                              dlt_hist_update_valid = 1'b0;
  logic                              hist_dlt_update_ready;
  hist_update_t                      dlt_hist_update = '0;
  logic                              hist_dlt_set_ready;
  logic                              llr_hist_read_valid = 1'b0;
  logic                              hist_llr_read_ready;
  logic            [BinAddrBits-1:0] llr_hist_read_bin = '0;
  logic                              hist_llr_read_data_valid;
  bin_pair_t                         hist_llr_read_data;
  logic                              wr_hist_read_valid = 1'b0;
  logic                              hist_wr_read_ready;
  logic            [BinAddrBits-1:0] wr_hist_read_bin = '0;
  logic                              hist_wr_read_data_valid;
  bin_pair_t                         hist_wr_read_data;
  logic                              wr_hist_release = 1'b0;
  logic                              regs_hist_read_valid = 1'b0;
  hist_host_addr_t                   regs_hist_read_addr = '0;
  logic                              hist_regs_read_ready;
  logic                              hist_regs_read_data_valid;
  logic            [    BinBits-1:0] hist_regs_read_data;
  logic            [   SetCount-1:0] regs_hist_release = '0;
  set_state_e      [   SetCount-1:0] hist_regs_set_state;
  logic                              hist_regs_saturated;
  logic                              hist_regs_busy;

  ryg_hist_ram u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sweep_unit_stop          (sweep_unit_stop),
      .regs_engine_abort        (regs_engine_abort),
      .sweep_hist_acquire       (sweep_hist_acquire),
      .sweep_hist_hold          (sweep_hist_hold),
      .hist_sweep_set_ready     (hist_sweep_set_ready),
      .hist_sweep_set_index     (hist_sweep_set_index),
      .hist_sweep_set_owned     (hist_sweep_set_owned),
      .sweep_hist_drain         (sweep_hist_drain),
      .hist_sweep_update_idle   (hist_sweep_update_idle),
      .hist_sweep_saturated     (hist_sweep_saturated),
      .dlt_hist_update_valid    (dlt_hist_update_valid),
      .hist_dlt_update_ready    (hist_dlt_update_ready),
      .dlt_hist_update          (dlt_hist_update),
      .hist_dlt_set_ready       (hist_dlt_set_ready),
      .llr_hist_read_valid      (llr_hist_read_valid),
      .hist_llr_read_ready      (hist_llr_read_ready),
      .llr_hist_read_bin        (llr_hist_read_bin),
      .hist_llr_read_data_valid (hist_llr_read_data_valid),
      .hist_llr_read_data       (hist_llr_read_data),
      .wr_hist_read_valid       (wr_hist_read_valid),
      .hist_wr_read_ready       (hist_wr_read_ready),
      .wr_hist_read_bin         (wr_hist_read_bin),
      .hist_wr_read_data_valid  (hist_wr_read_data_valid),
      .hist_wr_read_data        (hist_wr_read_data),
      .wr_hist_release          (wr_hist_release),
      .regs_hist_read_valid     (regs_hist_read_valid),
      .regs_hist_read_addr      (regs_hist_read_addr),
      .hist_regs_read_ready     (hist_regs_read_ready),
      .hist_regs_read_data_valid(hist_regs_read_data_valid),
      .hist_regs_read_data      (hist_regs_read_data),
      .regs_hist_release        (regs_hist_release),
      .hist_regs_set_state      (hist_regs_set_state),
      .hist_regs_saturated      (hist_regs_saturated),
      .hist_regs_busy           (hist_regs_busy)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Every value a count has held is kept with the cycles in which the block
  // may still show it, so a register read can accept the old or the new value.
  typedef struct {
    longint unsigned value;
    longint          start;
    longint          stop;
  } history_t;

  history_t        history           [SetCount] [Bins][Contexts][$];
  set_state_e      model_state       [SetCount];
  longint          model_filled      [SetCount];
  logic            model_saturated   [SetCount];
  int              model_owner;
  logic            model_hold;
  logic            model_wait;
  logic            model_clearing;
  longint unsigned model_saturations;
  longint unsigned seen_saturations;

  function automatic longint unsigned model_value(int set, int bin, int ctx);
    return history[set][bin][ctx][$].value;
  endfunction

  function automatic void model_write(int set, int bin, int ctx, longint unsigned value,
                                      longint stop);
    history[set][bin][ctx][$].stop = stop;
    history[set][bin][ctx].push_back('{value: value, start: cycle, stop: Open});
    while (history[set][bin][ctx].size() > 8) begin
      void'(history[set][bin][ctx].pop_front());
    end
  endfunction

  function automatic void model_init();
    for (int set = 0; set < SetCount; set++) begin
      model_state[set]     = SetFree;
      model_saturated[set] = 1'b0;
      for (int bin = 0; bin < Bins; bin++) begin
        for (int ctx = 0; ctx < Contexts; ctx++) begin
          history[set][bin][ctx].delete();
          history[set][bin][ctx].push_back('{value: 0, start: 0, stop: Open});
        end
      end
    end
    model_filled[0]   = -2;
    model_filled[1]   = -1;
    model_owner       = -1;
    model_hold        = 1'b0;
    model_wait        = 1'b0;
    model_clearing    = 1'b0;
    model_saturations = 0;
  endfunction

  // Least recently filled FREE set
  function automatic void model_try_take();
    int pick = -1;
    if (!model_wait) begin
      return;
    end
    for (int set = 0; set < SetCount; set++) begin
      if (model_state[set] == SetFree) begin
        if ((pick < 0) || (model_filled[set] < model_filled[pick])) begin
          pick = set;
        end
      end
    end
    if (pick < 0) begin
      return;
    end
    model_state[pick]     = SetFill;
    model_filled[pick]    = cycle;
    model_saturated[pick] = 1'b0;
    model_owner           = pick;
    model_wait            = 1'b0;
    model_clearing        = 1'b1;
    for (int bin = 0; bin < Bins; bin++) begin
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        model_write(pick, bin, ctx, 0, ClearPending);
      end
    end
  endfunction

  function automatic void model_clear_done(int set);
    for (int bin = 0; bin < Bins; bin++) begin
      for (int ctx = 0; ctx < Contexts; ctx++) begin
        for (int entry = 0; entry < history[set][bin][ctx].size(); entry++) begin
          if (history[set][bin][ctx][entry].stop == ClearPending) begin
            history[set][bin][ctx][entry].stop = cycle;
          end
        end
      end
    end
    model_clearing = 1'b0;
  endfunction

  function automatic void model_update(hist_update_t update);
    longint unsigned add              [Contexts];
    logic            saturated = 1'b0;
    add[0] = longint'(update.add_a);
    add[1] = longint'(update.add_b);
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      longint unsigned sum = model_value(model_owner, int'(update.bin), ctx) + add[ctx];
      if (sum > CountMax) begin
        sum       = CountMax;
        saturated = 1'b1;
      end
      model_write(model_owner, int'(update.bin), ctx, sum, cycle + HistoryLag);
    end
    if (saturated) begin
      model_saturated[model_owner] = 1'b1;
      model_saturations++;
    end
  endfunction

  function automatic logic model_owned();
    return (model_owner >= 0) &&
        ((model_state[model_owner] == SetFill) || (model_state[model_owner] == SetDrain));
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void fail(string message);
    $display("tb_hist: cycle %0d: %s", cycle, message);
    $fatal(1, "tb_hist: mismatch");
  endfunction

  task automatic check_states();
    for (int set = 0; set < SetCount; set++) begin
      if (hist_regs_set_state[set] != model_state[set]) begin
        fail($sformatf(
             "set %0d state %0d, expected %0d", set, hist_regs_set_state[set], model_state[set]));
      end
    end
    if (hist_sweep_set_owned != model_owned()) begin
      fail($sformatf("owned %0b, expected %0b", hist_sweep_set_owned, model_owned()));
    end
    if (model_owned() && (int'(hist_sweep_set_index) != model_owner)) begin
      fail($sformatf("set index %0d, expected %0d", hist_sweep_set_index, model_owner));
    end
    if (model_owned() && (hist_sweep_saturated != model_saturated[model_owner])) begin
      fail($sformatf(
           "saturated %0b, expected %0b", hist_sweep_saturated, model_saturated[model_owner]));
    end
    if (!model_owned() && hist_sweep_saturated) begin
      fail("saturated without an owned set");
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && hist_regs_saturated) begin
      seen_saturations++;
    end
  end

  // ---------------------------------------------------------------------------
  // Control pulses
  // ---------------------------------------------------------------------------
  // Inputs change at falling edges and outputs are sampled there, so the
  // values seen are exactly those of the next rising edge.
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic acquire(logic hold);
    sweep_hist_acquire = 1'b1;
    sweep_hist_hold    = hold;
    model_hold         = hold;
    model_wait         = 1'b1;
    model_try_take();
    @(negedge clk);
    sweep_hist_acquire = 1'b0;
    sweep_hist_hold    = 1'b0;
  endtask

  task automatic drain();
    sweep_hist_drain = 1'b1;
    if (model_owned() && (model_state[model_owner] == SetFill)) begin
      model_state[model_owner] = SetDrain;
    end
    @(negedge clk);
    sweep_hist_drain = 1'b0;
  endtask

  task automatic writer_release();
    wr_hist_release = 1'b1;
    if (model_owned()) begin
      model_state[model_owner] = model_hold ? SetHeld : SetFree;
      model_clearing = 1'b0;
    end
    model_try_take();
    @(negedge clk);
    wr_hist_release = 1'b0;
  endtask

  task automatic software_release(int set);
    regs_hist_release[set] = 1'b1;
    if (model_state[set] == SetHeld) begin
      model_state[set] = SetFree;
    end
    model_try_take();
    @(negedge clk);
    regs_hist_release = '0;
  endtask

  // An error stop cancels only a waiting acquire and lets the clear finish
  task automatic stop();
    sweep_unit_stop = 1'b1;
    model_wait      = 1'b0;
    @(negedge clk);
    sweep_unit_stop = 1'b0;
  endtask

  // The sweep controller raises its stop one cycle after the abort, except
  // when an error has already stopped the job
  task automatic abort(logic with_stop);
    regs_engine_abort = 1'b1;
    model_wait        = 1'b0;
    model_clearing    = 1'b0;
    @(negedge clk);
    regs_engine_abort = 1'b0;
    sweep_unit_stop   = with_stop;
    @(negedge clk);
    sweep_unit_stop = 1'b0;
  endtask

  // Wait for the clear of a newly taken set and check its duration
  task automatic wait_set_ready();
    longint waited;
    while (!hist_sweep_set_ready) begin
      @(negedge clk);
      if ((cycle - model_filled[model_owner]) > longint'(ClearCyclesMax)) begin
        fail("clear did not finish");
      end
    end
    waited = cycle - model_filled[model_owner];
    if (waited < longint'(BinCount)) begin
      fail($sformatf("clear finished after %0d cycles", waited));
    end
    if (!hist_dlt_set_ready || hist_regs_busy) begin
      fail("set ready without the delta alias or with busy");
    end
    model_clear_done(model_owner);
  endtask

  task automatic wait_update_idle();
    int waited = 0;
    while (!hist_sweep_update_idle || dlt_hist_update_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 64) begin
        fail("update path stays busy");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Preload through the behavioural array
  // ---------------------------------------------------------------------------
  task automatic preload(int set, int bin, longint unsigned value_a, longint unsigned value_b);
    bin_pair_t word;
    word.a = BinBits'(value_a);
    word.b = BinBits'(value_b);
    if (set == 0) begin
      u_dut.g_bank[0].u_ram.g_flops.memory_q[bin] = word;
    end else begin
      u_dut.g_bank[1].u_ram.g_flops.memory_q[bin] = word;
    end
    model_write(set, bin, 0, value_a, cycle);
    model_write(set, bin, 1, value_b, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Update driver
  // ---------------------------------------------------------------------------
  task automatic send_update(int bin, longint unsigned add_a, longint unsigned add_b, int gap);
    repeat (gap) @(negedge clk);
    dlt_hist_update_valid = 1'b1;
    dlt_hist_update.bin   = BinAddrBits'(bin);
    dlt_hist_update.add_a = CellCountBits'(add_a);
    dlt_hist_update.add_b = CellCountBits'(add_b);
    while (!hist_dlt_update_ready) begin
      @(negedge clk);
    end
    model_update(dlt_hist_update);
    @(negedge clk);
    dlt_hist_update_valid = 1'b0;
  endtask

  task automatic random_updates(int count, int bin_span);
    int last_bin = 0;
    for (int index = 0; index < count; index++) begin
      int bin;
      int choice = $urandom_range(0, 9);
      if (choice < 3) begin
        bin = last_bin;
      end else if (choice < 5) begin
        bin = AboveBin;
      end else begin
        bin = $urandom_range(0, bin_span - 1);
      end
      send_update(bin, longint'($urandom_range(0, int'(AddMax))), longint'($urandom_range(
                  0, int'(AddMax))), ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0);
      last_bin = bin;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream requesters
  // ---------------------------------------------------------------------------
  bin_pair_t llr_expected[$];
  bin_pair_t wr_expected [$];

  always @(negedge clk) begin
    if (rst_n && hist_llr_read_data_valid) begin
      if (llr_expected.size() == 0) begin
        fail("LLR data without a request");
      end else if (hist_llr_read_data != llr_expected[0]) begin
        fail($sformatf("LLR data %h, expected %h", hist_llr_read_data, llr_expected[0]));
      end else begin
        void'(llr_expected.pop_front());
      end
    end
    if (rst_n && hist_wr_read_data_valid) begin
      if (wr_expected.size() == 0) begin
        fail("writer data without a request");
      end else if (hist_wr_read_data != wr_expected[0]) begin
        fail($sformatf("writer data %h, expected %h", hist_wr_read_data, wr_expected[0]));
      end else begin
        void'(wr_expected.pop_front());
      end
    end
  end

  function automatic bin_pair_t model_pair(int bin);
    bin_pair_t pair;
    pair.a = BinBits'(model_value(model_owner, bin, 0));
    pair.b = BinBits'(model_value(model_owner, bin, 1));
    return pair;
  endfunction

  // Reads the bins in the given order with at most four outstanding and
  // returns the cycles from the first request to the last data
  task automatic stream_read(logic writer, int bin_order[$], logic gaps, output longint span);
    int     issued = 0;
    int     returned = 0;
    logic   presented = 1'b0;
    longint first = -1;
    while (returned < bin_order.size()) begin
      if (writer ? hist_wr_read_data_valid : hist_llr_read_data_valid) begin
        returned++;
      end
      if (!presented) begin
        if ((issued < bin_order.size()) && ((issued - returned) < int'(StreamOutstanding)) &&
            (!gaps || ($urandom_range(
                0, 3
            ) != 0))) begin
          presented = 1'b1;
          if (writer) begin
            wr_hist_read_valid = 1'b1;
            wr_hist_read_bin   = BinAddrBits'(bin_order[issued]);
          end else begin
            llr_hist_read_valid = 1'b1;
            llr_hist_read_bin   = BinAddrBits'(bin_order[issued]);
          end
        end else if (writer) begin
          wr_hist_read_valid = 1'b0;
        end else begin
          llr_hist_read_valid = 1'b0;
        end
      end
      if (presented && (writer ? hist_wr_read_ready : hist_llr_read_ready)) begin
        if (writer) begin
          wr_expected.push_back(model_pair(bin_order[issued]));
        end else begin
          llr_expected.push_back(model_pair(bin_order[issued]));
        end
        if (first < 0) begin
          first = cycle;
        end
        issued++;
        presented = 1'b0;
      end
      @(negedge clk);
    end
    if (writer) begin
      wr_hist_read_valid = 1'b0;
    end else begin
      llr_hist_read_valid = 1'b0;
    end
    span = cycle - first;
  endtask

  function automatic void all_bins(ref int bin_order[$], input logic shuffled);
    bin_order.delete();
    for (int bin = 0; bin < Bins; bin++) begin
      bin_order.push_back(bin);
    end
    if (shuffled) begin
      bin_order.shuffle();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  task automatic regs_read(int set, int ctx, int bin);
    longint          start;
    longint          accept;
    longint unsigned value;
    logic            found = 1'b0;
    regs_hist_read_valid          = 1'b1;
    regs_hist_read_addr.set_index = 1'(set);
    regs_hist_read_addr.context_b = 1'(ctx);
    regs_hist_read_addr.bin       = BinAddrBits'(bin);
    start                         = cycle;
    while (!hist_regs_read_ready) begin
      @(negedge clk);
    end
    accept = cycle;
    if ((accept - start) > longint'(RegsReadyCyclesMax)) begin
      fail($sformatf("register read taken after %0d cycles", accept - start));
    end
    @(negedge clk);
    regs_hist_read_valid = 1'b0;
    while (!hist_regs_read_data_valid) begin
      @(negedge clk);
      if ((cycle - accept) > longint'(RegsDataCyclesMax)) begin
        fail("register read data late");
      end
    end
    value = longint'(hist_regs_read_data);
    for (int entry = 0; entry < history[set][bin][ctx].size(); entry++) begin
      if ((history[set][bin][ctx][entry].value == value) &&
          (history[set][bin][ctx][entry].start <= cycle) &&
          (history[set][bin][ctx][entry].stop >= accept)) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf(
           "register read set %0d ctx %0d bin %0d returned %h, model %h",
           set,
           ctx,
           bin,
           value,
           model_value(
               set, bin, ctx
           )
           ));
    end
  endtask

  logic regs_reader_run = 1'b0;

  task automatic regs_reader(int bin_span);
    while (regs_reader_run) begin
      int bin = ($urandom_range(0, 4) == 0) ? AboveBin : $urandom_range(0, bin_span - 1);
      regs_read($urandom_range(0, SetCount - 1), $urandom_range(0, Contexts - 1), bin);
      cycles($urandom_range(0, 2));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic phase_reset();
    rst_n = 1'b0;
    model_init();
    cycles(3);
    if (hist_regs_read_ready || hist_llr_read_ready || hist_wr_read_ready ||
        hist_dlt_update_ready || hist_sweep_set_owned || hist_regs_busy) begin
      fail("ready or owned during reset");
    end
    // Garbage in both banks, the clear must remove it
    for (int set = 0; set < SetCount; set++) begin
      for (int bin = 0; bin < BinCount; bin++) begin
        preload(set, bin, longint'($urandom()), longint'($urandom()));
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    cycles(2);
    check_states();
  endtask

  task automatic phase_acquire_order();
    int     bin_order[$];
    longint span;

    // Set 0 first after reset, clear checked by a full stream
    acquire(1'b0);
    cycles(2);
    check_states();
    if (!hist_regs_busy) begin
      fail("busy low during the clear");
    end
    fork
      wait_set_ready();
      begin
        regs_read(1, 0, 17);
        regs_read(0, 1, 200);
        regs_read(0, 0, AboveBin);
      end
    join
    drain();
    cycles(1);
    check_states();
    all_bins(bin_order, 1'b0);
    stream_read(1'b0, bin_order, 1'b0, span);
    writer_release();
    cycles(2);
    check_states();
    software_release(0);
    cycles(2);
    check_states();

    // Set 1 next, then set 0 as the only FREE set
    acquire(1'b1);
    cycles(2);
    check_states();
    wait_set_ready();
    random_updates(40, 16);
    wait_update_idle();
    drain();
    all_bins(bin_order, 1'b1);
    stream_read(1'b1, bin_order, 1'b1, span);
    writer_release();
    cycles(2);
    check_states();

    acquire(1'b1);
    cycles(2);
    check_states();
    wait_set_ready();

    // Releases that must have no effect
    software_release(model_owner);
    cycles(2);
    check_states();
    random_updates(40, 16);
    wait_update_idle();
    writer_release();
    cycles(2);
    check_states();
    writer_release();
    cycles(2);
    check_states();

    // Both HELD, the acquire waits and the stop cancels it
    acquire(1'b0);
    cycles(2);
    check_states();
    if (!model_wait || hist_sweep_set_owned || !hist_regs_busy) begin
      fail("acquire not waiting with both sets HELD");
    end
    cycles(20);
    check_states();
    stop();
    cycles(2);
    if (hist_regs_busy) begin
      fail("busy after the stop cancelled the acquire");
    end
    software_release(1);
    cycles(8);
    check_states();

    // A waiting acquire completes on a software release
    acquire(1'b1);
    cycles(2);
    check_states();
    wait_set_ready();
    writer_release();
    cycles(2);
    check_states();
    acquire(1'b0);
    cycles(30);
    check_states();
    if (!hist_regs_busy) begin
      fail("busy low while the acquire waits");
    end
    software_release(0);
    cycles(2);
    check_states();
    wait_set_ready();
    writer_release();
    software_release(1);
    cycles(2);
    check_states();
  endtask

  task automatic phase_updates();
    int     bin_order[$];
    longint span;

    acquire(1'b1);
    cycles(2);
    check_states();

    // Register reads of both sets throughout the clear and the updates
    regs_reader_run = 1'b1;
    fork
      regs_reader(24);
      begin
        wait_set_ready();
        for (int bin = 0; bin < 8; bin++) begin
          send_update(bin, longint'(bin) + 1, 2 * longint'(bin) + 1, 0);
          send_update(bin, AddMax, AddMax, 0);
        end
        send_update(AboveBin, 5, 6, 0);
        send_update(AboveBin, 7, 8, 0);
        random_updates(600, 24);
        wait_update_idle();
        regs_reader_run = 1'b0;
      end
    join
    check_states();

    // Both requesters at once while registers read the same bank
    drain();
    cycles(1);
    check_states();
    regs_reader_run = 1'b1;
    fork
      regs_reader(24);
      begin
        fork
          begin
            int llr_order[$];
            longint llr_span;
            all_bins(llr_order, 1'b1);
            stream_read(1'b0, llr_order, 1'b1, llr_span);
          end
          begin
            int wr_order[$];
            longint wr_span;
            all_bins(wr_order, 1'b1);
            stream_read(1'b1, wr_order, 1'b0, wr_span);
          end
        join
        regs_reader_run = 1'b0;
      end
    join

    // One bin per cycle with nothing else on the bank
    all_bins(bin_order, 1'b0);
    stream_read(1'b0, bin_order, 1'b0, span);
    if (span > longint'(Bins) + 4) begin
      fail($sformatf("LLR stream of %0d bin_order took %0d cycles", Bins, span));
    end
    stream_read(1'b1, bin_order, 1'b0, span);
    if (span > longint'(Bins) + 4) begin
      fail($sformatf("writer stream of %0d bin_order took %0d cycles", Bins, span));
    end
    writer_release();
    cycles(2);
    check_states();
  endtask

  task automatic phase_saturation();
    int     bin_order[$];
    longint span;
    int     set;

    acquire(1'b0);
    cycles(2);
    check_states();
    set = model_owner;
    wait_set_ready();
    preload(set, 10, CountMax - 'h100, CountMax - 'h10);
    preload(set, 11, CountMax - 'h10, 0);
    preload(set, 12, CountMax, CountMax);
    cycles(1);

    // Exactly the maximum is not a saturation
    send_update(11, 'h10, 'h10, 0);
    wait_update_idle();
    cycles(2);
    check_states();
    if (model_saturated[set]) begin
      fail("model saturated without overflow");
    end

    // Overflow on A only, then on both, then at the ceiling
    send_update(10, 'h200, 'h1, 0);
    wait_update_idle();
    cycles(2);
    check_states();
    send_update(20, 1, 1, 0);
    send_update(10, 'h1, 'h100, 0);
    send_update(12, 0, 0, 0);
    send_update(12, 1, 0, 0);
    wait_update_idle();
    cycles(2);
    check_states();
    regs_read(set, 0, 10);
    regs_read(set, 1, 10);
    regs_read(set, 0, 12);

    // The above-range counts saturate through updates alone
    for (int index = 0; index < 16400; index++) begin
      send_update(AboveBin, AddMax, (index % 2 == 0) ? AddMax : 0, 0);
    end
    wait_update_idle();
    cycles(2);
    check_states();
    regs_read(set, 0, AboveBin);
    regs_read(set, 1, AboveBin);
    if (model_value(set, AboveBin, 0) != CountMax) begin
      fail("above-range test did not reach the maximum");
    end

    drain();
    all_bins(bin_order, 1'b0);
    stream_read(1'b1, bin_order, 1'b0, span);
    cycles(4);
    check_states();
    if (seen_saturations != model_saturations) begin
      fail($sformatf("%0d saturation pulses, expected %0d", seen_saturations, model_saturations));
    end
    writer_release();
    cycles(2);
    check_states();

    // The flag is cleared when the set is taken again
    acquire(1'b0);
    acquire_other_if_needed(set);
    cycles(2);
    check_states();
    if (hist_sweep_saturated) begin
      fail("saturation flag survived a new acquisition");
    end
    wait_set_ready();
    writer_release();
    cycles(2);
  endtask

  // Take sets until the given one is owned again
  task automatic acquire_other_if_needed(int set);
    if (model_owner != set) begin
      wait_set_ready();
      writer_release();
      acquire(1'b0);
    end
  endtask

  task automatic phase_abort_in_clear();
    int set;
    acquire(1'b0);
    set = model_owner;
    cycles(60);
    regs_read(set, 0, 3);
    abort(1'b1);
    cycles(1);
    check_states();
    if (hist_regs_busy) begin
      fail("busy after an abort in the clear");
    end
    for (int index = 0; index < 300; index++) begin
      @(negedge clk);
      if (hist_sweep_set_ready || hist_dlt_update_ready) begin
        fail("set ready after an aborted clear");
      end
    end
    if (hist_regs_set_state[set] != SetFill) begin
      fail("set left FILL after an aborted clear");
    end
    regs_read(set, 1, 250);
    writer_release();
    cycles(2);
    check_states();

    // An abort with nothing to stop changes nothing
    abort(1'b1);
    cycles(2);
    check_states();

    // A set taken in the abort cycle has its clear ended one cycle later
    sweep_hist_acquire = 1'b1;
    regs_engine_abort  = 1'b1;
    model_hold         = 1'b0;
    model_wait         = 1'b1;
    model_try_take();
    if (!model_owned()) begin
      fail("no FREE set for the abort in the acquire cycle");
    end
    set            = model_owner;
    model_clearing = 1'b0;
    @(negedge clk);
    sweep_hist_acquire = 1'b0;
    regs_engine_abort  = 1'b0;
    sweep_unit_stop    = 1'b1;
    @(negedge clk);
    sweep_unit_stop = 1'b0;
    check_states();
    if (hist_regs_busy) begin
      fail("busy two cycles after an abort in the acquire cycle");
    end
    for (int index = 0; index < 300; index++) begin
      @(negedge clk);
      if (hist_sweep_set_ready || hist_regs_busy) begin
        fail("clear resumed after an abort in the acquire cycle");
      end
    end
    writer_release();
    cycles(2);
    check_states();
  endtask

  // A stop for an error lets the clear run to its end, and the set is drained
  // only then, with every count zero. An abort that follows while the clear
  // still runs cancels it.
  task automatic phase_error_in_clear();
    int     bin_order[$];
    longint span;
    int     set;

    for (int other = 0; other < SetCount; other++) begin
      for (int bin = 0; bin < BinCount; bin++) begin
        preload(other, bin, longint'($urandom()), longint'($urandom()));
      end
    end
    acquire(1'b1);
    set = model_owner;
    cycles(40);
    regs_read(set, 1, 200);
    stop();
    check_states();
    if (!hist_regs_busy || hist_sweep_update_idle) begin
      fail("clear ended by an error stop");
    end
    fork
      wait_set_ready();
      begin
        regs_read(set, 0, 255);
        regs_read(set, 1, 0);
      end
    join
    if (!hist_sweep_update_idle) begin
      fail("update path busy after the clear");
    end
    drain();
    cycles(1);
    check_states();
    all_bins(bin_order, 1'b1);
    stream_read(1'b1, bin_order, 1'b0, span);
    regs_read(set, 0, AboveBin);
    regs_read(set, 1, 128);
    writer_release();
    cycles(2);
    check_states();
    software_release(set);
    cycles(2);
    check_states();

    // Abort after the error stop, while the clear still runs
    acquire(1'b0);
    set = model_owner;
    cycles(30);
    stop();
    cycles(30);
    if (!hist_regs_busy || hist_sweep_update_idle) begin
      fail("clear ended by an error stop");
    end
    abort(1'b0);
    if (hist_regs_busy) begin
      fail("busy after an abort in the clear");
    end
    cycles(1);
    check_states();
    if (!hist_sweep_update_idle) begin
      fail("update path busy after an aborted clear");
    end
    for (int index = 0; index < 300; index++) begin
      @(negedge clk);
      if (hist_sweep_set_ready || hist_regs_busy) begin
        fail("clear resumed after an abort");
      end
    end
    if (hist_regs_set_state[set] != SetFill) begin
      fail("set left FILL after an aborted clear");
    end
    writer_release();
    cycles(2);
    check_states();
  endtask

  task automatic phase_reset_in_traffic();
    int     bin_order[$];
    longint span;
    acquire(1'b1);
    wait_set_ready();
    fork
      random_updates(200, 32);
    join_none
    cycles(100);
    disable fork;
    dlt_hist_update_valid = 1'b0;
    rst_n = 1'b0;
    model_init();
    cycles(2);
    if (hist_regs_read_ready || hist_dlt_update_ready || hist_sweep_set_owned ||
        hist_regs_busy || (hist_regs_set_state != '0) || hist_regs_saturated) begin
      fail("state kept through reset");
    end
    rst_n = 1'b1;

    // Acquire and register read in the first cycle out of reset
    fork
      acquire(1'b0);
      regs_read(1, 1, AboveBin);
    join
    cycles(1);
    check_states();
    wait_set_ready();
    drain();
    all_bins(bin_order, 1'b0);
    stream_read(1'b0, bin_order, 1'b0, span);
    writer_release();
    cycles(2);
    check_states();
  endtask

  // ---------------------------------------------------------------------------
  // Release against a set becoming HELD
  // ---------------------------------------------------------------------------
  // The software release of the owned set is driven from two cycles before to
  // two cycles after the writer release that makes it HELD. It takes effect
  // only in a later cycle, when the set is already HELD.
  task automatic phase_release_meets_hold();
    int set;
    bit met;

    for (int other = 0; other < SetCount; other++) begin
      if (model_state[other] == SetHeld) begin
        software_release(other);
      end
    end

    for (int offset = -2; offset <= 2; offset++) begin
      acquire(1'b1);
      cycles(2);
      check_states();
      wait_set_ready();
      set = model_owner;
      met = 1'b0;

      fork
        begin
          cycles(2);
          wr_hist_release = 1'b1;
          @(negedge clk);
          wr_hist_release = 1'b0;
        end
        begin
          cycles(2 + offset);
          regs_hist_release[set] = 1'b1;
          @(negedge clk);
          regs_hist_release = '0;
        end
        begin
          repeat (5) begin
            @(posedge clk);
            met |= wr_hist_release && regs_hist_release[set];
          end
        end
      join

      if (met != (offset == 0)) begin
        fail($sformatf("offset %0d: releases met %0b", offset, met));
      end
      model_state[set] = (offset > 0) ? SetFree : SetHeld;
      model_clearing   = 1'b0;
      cycles(2);
      check_states();

      if (model_state[set] == SetHeld) begin
        software_release(set);
        cycles(2);
        check_states();
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    process::self().srandom(Seed);
    seen_saturations = 0;
    phase_reset();
    phase_acquire_order();
    phase_release_meets_hold();
    phase_updates();
    phase_saturation();
    phase_abort_in_clear();
    phase_error_in_clear();
    phase_reset_in_traffic();
    cycles(10);
    $display("PASS hist");
    $finish;
  end

endmodule
