// =============================================================================
// tb_delta.sv
// Self-checking unit testbench of the delta engine
// =============================================================================

module tb_delta;

  import ryg_pkg::*;
  import tb_delta_pkg::*;

  localparam int Seed = 20240611;
  localparam longint JobTimeout = 400000;
  localparam int LatencyLimit = 8;
  localparam int WatchdogCycles = 64;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                              phy_data_valid = 1'b0;
  logic                              phy_data_ready;
  logic         [      BeatBits-1:0] phy_data = '0;
  logic                              phy_data_last = 1'b0;
  logic                              seq_dlt_dout_start = 1'b0;
  read_ctx_t                         seq_dlt_ctx = '0;
  logic                              dlt_seq_credit;
  logic                              dlt_seq_burst_busy;
  logic                              dlt_seq_beat;
  logic                              sweep_unit_stop = 1'b0;
  logic                              dlt_sweep_read_done;
  logic         [ CellCountBits-1:0] dlt_sweep_conducting;
  logic                              dlt_sweep_length_error;
  logic                              dlt_sweep_idle;
  logic                              dlt_hist_update_valid;
  logic                              hist_dlt_update_ready = 1'b0;
  hist_update_t                      dlt_hist_update;
  logic                              hist_dlt_set_ready = 1'b1;
  logic                              dlt_wr_record_valid;
  logic                              wr_dlt_record_ready = 1'b0;
  read_record_t                      dlt_wr_record;
  logic                              dlt_wr_window_valid;
  logic                              wr_dlt_window_ready = 1'b0;
  logic                              dlt_wr_window_buffer;
  logic         [   AxiAddrBits-1:0] dlt_wr_window_addr;
  logic                              wr_dlt_window_done = 1'b0;
  logic                              wr_dlt_window_read_valid = 1'b0;
  logic                              wr_dlt_window_read_buffer = 1'b0;
  logic         [WindowAddrBits-1:0] wr_dlt_window_read_addr = '0;
  logic         [WindowWordBits-1:0] dlt_wr_window_read_data;
  logic         [               1:0] fetch_dlt_map_ready = '0;
  logic                              dlt_fetch_class_read_valid;
  logic                              dlt_fetch_class_read_buffer;
  logic         [ PairIndexBits-1:0] dlt_fetch_class_read_addr;
  logic         [ ClassWordBits-1:0] fetch_dlt_class_read_data = '0;
  logic                              dlt_fetch_map_release;
  logic                              dlt_fetch_map_release_buffer;
  logic                              dlt_regs_busy;
  logic                              dlt_regs_read_done;
  logic                              dlt_regs_stray_beat;
  logic                              dlt_regs_stall;

  ryg_delta_engine u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .phy_data_valid              (phy_data_valid),
      .phy_data_ready              (phy_data_ready),
      .phy_data                    (phy_data),
      .phy_data_last               (phy_data_last),
      .seq_dlt_dout_start          (seq_dlt_dout_start),
      .seq_dlt_ctx                 (seq_dlt_ctx),
      .dlt_seq_credit              (dlt_seq_credit),
      .dlt_seq_burst_busy          (dlt_seq_burst_busy),
      .dlt_seq_beat                (dlt_seq_beat),
      .sweep_unit_stop             (sweep_unit_stop),
      .dlt_sweep_read_done         (dlt_sweep_read_done),
      .dlt_sweep_conducting        (dlt_sweep_conducting),
      .dlt_sweep_length_error      (dlt_sweep_length_error),
      .dlt_sweep_idle              (dlt_sweep_idle),
      .dlt_hist_update_valid       (dlt_hist_update_valid),
      .hist_dlt_update_ready       (hist_dlt_update_ready),
      .dlt_hist_update             (dlt_hist_update),
      .hist_dlt_set_ready          (hist_dlt_set_ready),
      .dlt_wr_record_valid         (dlt_wr_record_valid),
      .wr_dlt_record_ready         (wr_dlt_record_ready),
      .dlt_wr_record               (dlt_wr_record),
      .dlt_wr_window_valid         (dlt_wr_window_valid),
      .wr_dlt_window_ready         (wr_dlt_window_ready),
      .dlt_wr_window_buffer        (dlt_wr_window_buffer),
      .dlt_wr_window_addr          (dlt_wr_window_addr),
      .wr_dlt_window_done          (wr_dlt_window_done),
      .wr_dlt_window_read_valid    (wr_dlt_window_read_valid),
      .wr_dlt_window_read_buffer   (wr_dlt_window_read_buffer),
      .wr_dlt_window_read_addr     (wr_dlt_window_read_addr),
      .dlt_wr_window_read_data     (dlt_wr_window_read_data),
      .fetch_dlt_map_ready         (fetch_dlt_map_ready),
      .dlt_fetch_class_read_valid  (dlt_fetch_class_read_valid),
      .dlt_fetch_class_read_buffer (dlt_fetch_class_read_buffer),
      .dlt_fetch_class_read_addr   (dlt_fetch_class_read_addr),
      .fetch_dlt_class_read_data   (fetch_dlt_class_read_data),
      .dlt_fetch_map_release       (dlt_fetch_map_release),
      .dlt_fetch_map_release_buffer(dlt_fetch_map_release_buffer),
      .dlt_regs_busy               (dlt_regs_busy),
      .dlt_regs_read_done          (dlt_regs_read_done),
      .dlt_regs_stray_beat         (dlt_regs_stray_beat),
      .dlt_regs_stall              (dlt_regs_stall)
  );

  // ===========================================================================
  // Test items
  // ===========================================================================
  typedef enum int {
    FaultNone,
    FaultEarlyLast,
    FaultLateLast,
    FaultStop,
    FaultCut
  } fault_e;

  class read_item_c;
    page_c            page;
    int               n;
    read_ctx_t        ctx;
    bit        [63:0] data            [$];
    bit               last            [$];
    int               real_beats;
    fault_e           fault;
    int               fault_beat;
    longint           last_beat_cycle;
    bit               flushed;
    bit               after_fault;
  endclass

  class job_c;
    string  name;
    page_c  pages                 [$];
    int     gap_permille;
    int     dout_gap_max;
    int     update_stall_permille;
    int     record_stall_permille;
    int     window_stall_permille;
    int     stray_permille;
    bit     wait_done;
    int     fault_read;
    fault_e fault;
    int     fault_beat;
    int     stop_delay;
    int     set_hold_cycles;

    function new(string name);
      this.name       = name;
      this.fault_read = -1;
      this.fault      = FaultNone;
      this.stop_delay = 3;
    endfunction
  endclass

  // ===========================================================================
  // Shared state of drivers and monitors
  // ===========================================================================
  longint           cycle = 0;
  job_c             job;
  read_item_c       seq_queue               [$];
  read_item_c       seq_current;
  int               seq_age;
  int               seq_delay;
  read_item_c       phy_current;
  int               phy_position;
  longint           phy_start_cycle;
  int               phy_after_stop;
  read_item_c       issued                  [$];
  int               stop_countdown = 0;
  logic             set_ready_before = 1'b0;
  logic       [1:0] map_ready_before = '0;
  bit               job_stopped;
  bit               lenient;

  // Expectations
  typedef struct {
    page_c   page;
    update_t items[$];
  } update_set_t;

  update_set_t                      update_sets           [  $];
  read_record_t                     record_expect         [  $];
  page_c                            dump_expect           [  $];
  int                               page_done             [int];
  longint                           page_sum_a            [int];
  longint                           page_sum_b            [int];
  longint                           job_hist_a            [257];
  longint                           job_hist_b            [257];

  // Counters
  int                               expected_strays;
  int                               seen_strays;
  int                               expected_taken;
  int                               seen_taken;
  int                               stall_cycles = 0;
  int                               dout_hold_cycles;
  int                               short_hold_cycles = 0;
  int                               reads_done;
  int                               latency_max = 0;
  int                               latency_max_class = 0;
  int                               dumps_checked;
  int                               records_checked;
  int                               updates_checked;

  // Class map buffers of the fetch model
  bit           [ClassWordBits-1:0] class_mem             [  2] [PageStatePairs];
  int                               class_page            [  2];
  int                               class_load_at         [  2];
  int                               class_load_page       [  2];

  function automatic bit chance(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // ===========================================================================
  // PHY, sequencer and sweep driver
  // ===========================================================================
  task automatic stop_now();
    sweep_unit_stop = 1'b1;
    job_stopped     = 1'b1;
    seq_queue.delete();
    seq_current = null;
    if (phy_current != null && phy_position < phy_current.data.size()) begin
      phy_current.flushed = 1'b1;
      phy_after_stop      = $urandom_range(0, 3);
    end
  endtask

  always @(negedge clk) begin
    bit phy_free;
    bit stop_here;

    sweep_unit_stop    = 1'b0;
    seq_dlt_dout_start = 1'b0;
    phy_data_valid     = 1'b0;
    phy_data_last      = 1'b0;
    phy_data           = {$urandom, $urandom};
    stop_here          = 1'b0;

    if (rst_n && job != null) begin
      // PHY beats
      if (phy_current != null && phy_position < phy_current.data.size() &&
          cycle > phy_start_cycle && !chance(
              job.gap_permille
          )) begin
        if (phy_current.flushed && phy_after_stop == 0) begin
          phy_position = phy_current.data.size();
        end else begin
          phy_data_valid = 1'b1;
          phy_data       = phy_current.data[phy_position];
          phy_data_last  = phy_current.last[phy_position];
          if (phy_current.flushed) begin
            phy_after_stop--;
            expected_strays++;
          end else if (phy_position >= phy_current.real_beats) begin
            expected_strays++;
          end else begin
            expected_taken++;
            if (phy_position == phy_current.real_beats - 1) begin
              phy_current.last_beat_cycle = cycle;
            end
            if (phy_current.fault == FaultStop && phy_position == phy_current.fault_beat) begin
              stop_here = 1'b1;
            end
          end
          phy_position++;
        end
      end else if ((phy_current == null || phy_position >= phy_current.data.size()) &&
                   (seq_queue.size() > 0 || seq_current != null) && chance(
              job.stray_permille
          )) begin
        phy_data_valid = 1'b1;
        phy_data_last  = chance(200);
        expected_strays++;
        if ($test$plusargs("trace")) $display("%0d stray injected", cycle);
      end

      // A burst that the PHY ended short keeps the credit low, so the watchdog of the
      // sequencer ends the job
      if (phy_current != null && phy_position >= phy_current.data.size() && dlt_seq_burst_busy)
      begin
        short_hold_cycles++;
      end else begin
        short_hold_cycles = 0;
      end
      if (short_hold_cycles == WatchdogCycles && stop_countdown == 0) begin
        stop_countdown = 1;
      end

      // Sweep stop, after a length error or in the middle of a burst
      if (stop_countdown == 1 || stop_here) begin
        stop_now();
      end
      if (stop_countdown > 0) begin
        stop_countdown--;
      end

      // Sequencer: present the context, then the DOUT once credit is held
      if (!sweep_unit_stop) begin
        if (seq_current == null && seq_queue.size() > 0 && !(job.wait_done && issued.size() > 0))
        begin
          seq_current = seq_queue.pop_front();
          seq_age     = 0;
          seq_delay   = $urandom_range(0, job.dout_gap_max);
        end
        if (seq_current != null) begin
          seq_dlt_ctx = seq_current.ctx;
          phy_free = (phy_current == null) || (phy_position >= phy_current.data.size());
          if (seq_age >= 2 && seq_delay == 0 && phy_free && dlt_seq_credit) begin
            seq_dlt_dout_start = 1'b1;
            if ($test$plusargs("trace")) $display("%0d dout", cycle);
            issued.push_back(seq_current);
            phy_current     = seq_current;
            phy_position    = 0;
            phy_start_cycle = cycle;
            seq_current     = null;
          end else begin
            if (seq_age >= 2 && seq_delay == 0 && phy_free) begin
              if ($test$plusargs("trace")) $display("%0d hold read %0d", cycle, seq_current.n);
              dout_hold_cycles++;
            end
            seq_age++;
            if (seq_delay > 0 && phy_free) begin
              seq_delay--;
            end
          end
        end
      end

      // Back-pressure of the histogram RAM and the writer
      hist_dlt_update_ready = !chance(job.update_stall_permille);
      wr_dlt_record_ready   = !chance(job.record_stall_permille);
      wr_dlt_window_ready   = !chance(job.window_stall_permille);
      hist_dlt_set_ready    = (job.set_hold_cycles == 0);
      if (job.set_hold_cycles > 0) begin
        job.set_hold_cycles--;
      end
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dlt_regs_stall) begin
        stall_cycles++;
      end
      if (dlt_regs_stray_beat) begin
        if ($test$plusargs("trace")) $display("%0d stray seen", cycle);
        seen_strays++;
      end
      if (dlt_seq_beat) begin
        seen_taken++;
      end

      // Read completion in issue order
      if (dlt_sweep_read_done) begin
        read_item_c item;
        int latency;
        if (issued.size() == 0) $fatal(1, "read_done with no read issued");
        item = issued.pop_front();
        if (item.fault != FaultNone) $fatal(1, "read_done for a faulty read %0d", item.n);
        if (item.after_fault) begin
          // A read started after a length error completes on page state the job no longer
          // trusts, so only its place in the order is checked
          lenient = 1'b1;
        end else if (dlt_sweep_conducting != item.page.counts[item.n].conducting) begin
          $fatal(1, "page %0d read %0d conducting %0d expected %0d", item.page.index, item.n,
                 dlt_sweep_conducting, item.page.counts[item.n].conducting);
        end
        latency = int'(cycle - item.last_beat_cycle);
        if ($test$plusargs("latency") && latency > 4) begin
          $display("latency %0d: %s page %0d read %0d beats %0d classify %0d", latency, job.name,
                   item.page.index, item.n, item.page.beats, item.ctx.classify);
        end
        if (item.after_fault) begin
          // Words left by the failed read are discarded first, so the tail is longer
        end else if (item.ctx.classify) begin
          if (latency > latency_max_class) latency_max_class = latency;
        end else if (latency > latency_max) begin
          latency_max = latency;
        end
        if (latency > LatencyLimit && !item.after_fault) begin
          $fatal(1, "read_done %0d cycles after the last beat", latency);
        end
        reads_done++;
        if (!item.ctx.bisect && !item.after_fault) begin
          update_set_t set;
          set.page  = item.page;
          set.items = item.page.updates[item.n];
          update_sets.push_back(set);
        end
        if (item.ctx.records && !item.after_fault) begin
          record_expect.push_back('{ctx: item.ctx, counts: item.page.counts[item.n]});
        end
        if (item.ctx.last_of_page && !item.after_fault) begin
          page_done[item.page.index] = 1;
          if (item.ctx.window) begin
            dump_expect.push_back(item.page);
          end
        end
      end

      if (dlt_sweep_length_error) begin
        read_item_c item;
        if (issued.size() == 0) $fatal(1, "length error with no read issued");
        item = issued.pop_front();
        if (item.fault != FaultEarlyLast && item.fault != FaultLateLast && item.fault != FaultCut)
        begin
          $fatal(1, "unexpected length error on read %0d", item.n);
        end
        stop_countdown = (job.stop_delay > 3) ? job.stop_delay : $urandom_range(1, 3);
        foreach (issued[i]) issued[i].after_fault = 1'b1;
        foreach (seq_queue[i]) seq_queue[i].after_fault = 1'b1;
        if (seq_current != null) seq_current.after_fault = 1'b1;
      end

      if (sweep_unit_stop) begin
        issued.delete();
      end

      // Credit holds only for a context whose resources were ready a cycle earlier
      if (seq_dlt_dout_start && !dlt_seq_credit) $fatal(1, "DOUT without credit");
      if (seq_dlt_dout_start && !seq_dlt_ctx.bisect && !set_ready_before) begin
        $fatal(1, "DOUT granted while the histogram set was not ready");
      end
      if (seq_dlt_dout_start && seq_dlt_ctx.classify &&
          !map_ready_before[seq_dlt_ctx.page_index[0]]) begin
        $fatal(1, "DOUT granted while the class map was not ready");
      end
      set_ready_before <= hist_dlt_set_ready;
      map_ready_before <= fetch_dlt_map_ready;

      // Histogram updates, matched against the oldest read's expected set
      if (dlt_hist_update_valid && hist_dlt_update_ready) begin
        int found;
        while (update_sets.size() > 0 && update_sets[0].items.size() == 0) begin
          void'(update_sets.pop_front());
        end
        if (update_sets.size() == 0 && !lenient) $fatal(1, "histogram update with none expected");
        found = -1;
        if (update_sets.size() != 0)
          foreach (update_sets[0].items[i]) begin
            if (found < 0 && update_sets[0].items[i].bin == int'(dlt_hist_update.bin) &&
              update_sets[0].items[i].add_a == int'(dlt_hist_update.add_a) &&
              update_sets[0].items[i].add_b == int'(dlt_hist_update.add_b)) begin
              found = i;
            end
          end
        if (found < 0 && lenient && update_sets.size() == 0) begin
        end else if (found < 0) begin
          $display("expected updates of page %0d:", update_sets[0].page.index);
          foreach (update_sets[0].items[i]) begin
            $display("  bin %0d a %0d b %0d", update_sets[0].items[i].bin,
                     update_sets[0].items[i].add_a, update_sets[0].items[i].add_b);
          end
          $fatal(1, "unexpected update bin %0d a %0d b %0d", dlt_hist_update.bin,
                 dlt_hist_update.add_a, dlt_hist_update.add_b);
        end
        if (found >= 0) begin
          page_sum_a[update_sets[0].page.index] += longint'(dlt_hist_update.add_a);
          page_sum_b[update_sets[0].page.index] += longint'(dlt_hist_update.add_b);
          update_sets[0].items.delete(found);
          job_hist_a[dlt_hist_update.bin] += longint'(dlt_hist_update.add_a);
          job_hist_b[dlt_hist_update.bin] += longint'(dlt_hist_update.add_b);
          updates_checked++;
        end
      end

      // Read records in read order
      if (dlt_wr_record_valid && wr_dlt_record_ready) begin
        read_record_t expected;
        if (record_expect.size() == 0 && !lenient) $fatal(1, "read record with none expected");
        if (record_expect.size() != 0) begin
          expected = record_expect.pop_front();
        end else begin
          expected = dlt_wr_record;
        end
        if (dlt_wr_record != expected) begin
          $display("record got      %p", dlt_wr_record.counts);
          $display("record expected %p", expected.counts);
          $fatal(1, "read record mismatch, page %0d read %0d", expected.ctx.page_index,
                 expected.ctx.read_index);
        end
        records_checked++;
      end

      // Class map reads only touch loaded buffers
      if (dlt_fetch_class_read_valid && !fetch_dlt_map_ready[dlt_fetch_class_read_buffer]) begin
        $fatal(1, "class map read of buffer %0d that is not ready", dlt_fetch_class_read_buffer);
      end
    end
  end

  // ===========================================================================
  // Reference fetch model: class maps with a two-cycle read
  // ===========================================================================
  logic                     class_pipe_valid = 1'b0;
  logic                     class_pipe_buffer = 1'b0;
  logic [PairIndexBits-1:0] class_pipe_addr = '0;

  always @(posedge clk) begin
    fetch_dlt_class_read_data <= class_pipe_valid ?
        class_mem[class_pipe_buffer][class_pipe_addr] : {8{$urandom}};
    class_pipe_valid <= dlt_fetch_class_read_valid;
    class_pipe_buffer <= dlt_fetch_class_read_buffer;
    class_pipe_addr <= dlt_fetch_class_read_addr;
  end

  task automatic load_class(int buffer, page_c page);
    for (int p = 0; p < PageStatePairs; p++) begin
      class_mem[buffer][p] = page.class_word(p);
    end
    class_page[buffer] = page.index;
  endtask

  always @(negedge clk) begin
    if (rst_n && job != null) begin
      for (int b = 0; b < 2; b++) begin
        if (class_load_at[b] >= 0) begin
          if (class_load_at[b] == 0) begin
            load_class(b, job.pages[class_load_page[b]]);
            fetch_dlt_map_ready[b] = 1'b1;
            class_load_at[b]       = -1;
          end else begin
            class_load_at[b]--;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dlt_fetch_map_release) begin
      int b;
      b = int'(dlt_fetch_map_release_buffer);
      if (!fetch_dlt_map_ready[b]) $fatal(1, "release of class buffer %0d not held", b);
      fetch_dlt_map_ready[b] <= 1'b0;
      if (class_page[b] + 2 < job.pages.size()) begin
        class_load_page[b] = class_page[b] + 2;
        class_load_at[b]   = $urandom_range(0, 20);
      end
    end
  end

  // ===========================================================================
  // Result writer model: window dumps
  // ===========================================================================
  typedef struct {
    bit              buffer;
    longint unsigned addr;
  } dump_t;

  dump_t                      dump_queue      [          $];
  bit                         dump_active = 0;
  int                         dump_next;
  int                         dump_seen;
  bit    [WindowWordBits-1:0] dump_words      [WindowBeats];
  logic                       dump_pipe_valid [          2] = '{1'b0, 1'b0};
  logic  [WindowAddrBits-1:0] dump_pipe_addr  [          2];
  bit                         dump_finish = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dlt_wr_window_valid && wr_dlt_window_ready) begin
        dump_queue.push_back('{dlt_wr_window_buffer, 64'(dlt_wr_window_addr)});
      end
      if (dump_pipe_valid[1]) begin
        dump_words[dump_pipe_addr[1]] = dlt_wr_window_read_data;
        dump_seen++;
      end
      dump_pipe_valid[1] <= dump_pipe_valid[0];
      dump_pipe_addr[1]  <= dump_pipe_addr[0];
      dump_pipe_valid[0] <= wr_dlt_window_read_valid;
      dump_pipe_addr[0]  <= wr_dlt_window_read_addr;
    end
  end

  task automatic check_dump(dump_t dump);
    page_c page;
    if (dump_expect.size() == 0) $fatal(1, "window dump with none expected");
    page = dump_expect.pop_front();
    if (dump.addr != page.addr)
      $fatal(1, "window dump address %0h expected %0h", dump.addr, page.addr);
    for (int w = 0; w < WindowBeats; w++) begin
      for (int i = 0; i < Cells; i++) begin
        bit [9:0] got;
        got = dump_words[w][10*i+:10];
        if (got != page.window_rec[w*Cells+i]) begin
          $fatal(1, "page %0d window beat %0d cell %0d record %03h expected %03h", page.index, w,
                 i, got, page.window_rec[w*Cells+i]);
        end
      end
    end
    dumps_checked++;
  endtask

  always @(negedge clk) begin
    wr_dlt_window_read_valid = 1'b0;
    wr_dlt_window_done       = 1'b0;
    if (rst_n && job != null) begin
      if (dump_finish) begin
        wr_dlt_window_done = 1'b1;
        dump_finish        = 0;
      end else if (!dump_active && dump_queue.size() > 0) begin
        dump_active = 1;
        dump_next   = 0;
        dump_seen   = 0;
      end else if (dump_active) begin
        if (dump_next < WindowBeats) begin
          if (!chance(job.window_stall_permille)) begin
            wr_dlt_window_read_valid  = 1'b1;
            wr_dlt_window_read_buffer = dump_queue[0].buffer;
            wr_dlt_window_read_addr   = WindowAddrBits'(dump_next);
            dump_next++;
          end
        end else if (dump_seen == WindowBeats) begin
          check_dump(dump_queue.pop_front());
          dump_active = 0;
          dump_finish = 1;
        end
      end
    end
  end

  // ===========================================================================
  // Job runner
  // ===========================================================================
  longint next_addr = 64'h1_0000;

  function automatic page_c new_page(int index, int beats, int levels, int repeats, order_e order,
                                     int first_offset, int step, profile_e profile);
    page_c page;
    page         = new(index, beats, levels, repeats, order, first_offset, step);
    page.profile = profile;
    page.seed    = $urandom;
    page.addr    = next_addr;
    next_addr += 64'h1_0000;
    for (int c = 0; c < beats * Cells; c++) begin
      page.cls[c]        = 2'($urandom);
      page.threshold[c]  = $urandom_range(0, 40) - 20;
      page.level_mask[c] = 16'($urandom);
    end
    return page;
  endfunction

  task automatic run_job(job_c j);
    longint start;
    int     reads;
    int     global_read;

    // Model results first
    foreach (j.pages[p]) begin
      j.pages[p].build();
      j.pages[p].compute();
      if (j.pages[p].order != OrderBisecting) begin
        if (j.pages[p].population[0] + j.pages[p].population[1] + j.pages[p].population[2] !=
            j.pages[p].beats * Cells) begin
          $fatal(1, "model population");
        end
      end
    end

    // Fresh bookkeeping
    update_sets.delete();
    record_expect.delete();
    dump_expect.delete();
    page_done.delete();
    page_sum_a.delete();
    page_sum_b.delete();
    foreach (job_hist_a[b]) begin
      job_hist_a[b] = 0;
      job_hist_b[b] = 0;
    end
    expected_strays     = 0;
    seen_strays         = 0;
    expected_taken      = 0;
    seen_taken          = 0;
    dout_hold_cycles    = 0;
    reads_done          = 0;
    job_stopped         = 0;
    lenient             = 0;
    updates_checked     = 0;
    records_checked     = 0;
    dumps_checked       = 0;

    // Class maps of the first two pages
    fetch_dlt_map_ready = '0;
    class_load_at       = '{-1, -1};
    if (j.pages[0].classify) begin
      for (int b = 0; b < 2 && b < j.pages.size(); b++) begin
        class_load_page[b] = b;
        class_load_at[b]   = $urandom_range(0, 10);
      end
    end

    // Reads in sweep order
    global_read = 0;
    foreach (j.pages[p]) begin
      for (int n = 0; n < j.pages[p].reads(); n++) begin
        read_item_c item;
        item            = new;
        item.page       = j.pages[p];
        item.n          = n;
        item.ctx        = j.pages[p].ctx(n);
        item.real_beats = j.pages[p].beats;
        item.fault      = FaultNone;
        for (int b = 0; b < j.pages[p].beats; b++) begin
          item.data.push_back(j.pages[p].beat_data(n, b));
          item.last.push_back(b == j.pages[p].beats - 1);
        end
        if (global_read == j.fault_read) begin
          item.fault      = j.fault;
          item.fault_beat = j.fault_beat;
          case (j.fault)
            FaultEarlyLast: begin
              item.real_beats = j.fault_beat + 1;
              while (item.data.size() > item.real_beats) begin
                void'(item.data.pop_back());
                void'(item.last.pop_back());
              end
              item.last[j.fault_beat] = 1'b1;
            end
            FaultCut: begin
              // The PHY ends the burst without a last flag and takes the next DOUT
              item.real_beats = j.fault_beat;
              while (item.data.size() > item.real_beats) begin
                void'(item.data.pop_back());
                void'(item.last.pop_back());
              end
            end
            FaultLateLast: begin
              item.last[item.real_beats-1] = 1'b0;
              for (int extra = 0; extra < j.fault_beat; extra++) begin
                item.data.push_back({$urandom, $urandom});
                item.last.push_back(extra == j.fault_beat - 1);
              end
            end
            default: ;
          endcase
        end
        seq_queue.push_back(item);
        global_read++;
      end
    end
    reads = global_read;

    start = cycle;
    job   = j;
    forever begin
      @(posedge clk);
      if (cycle - start > JobTimeout) begin
        $fatal(1, "%s: timeout, %0d reads done, %0d issued, %0d queued", j.name, reads_done,
               issued.size(), seq_queue.size());
      end
      if (seq_queue.size() == 0 && seq_current == null && issued.size() == 0 &&
          (phy_current == null || phy_position >= phy_current.data.size()) &&
          stop_countdown == 0 && dump_queue.size() == 0 && !dump_active && !dump_finish &&
          dlt_sweep_idle && !dlt_hist_update_valid && !dlt_wr_record_valid) begin
        break;
      end
    end
    repeat (4) @(posedge clk);

    // End of job checks
    foreach (update_sets[s]) begin
      if (update_sets[s].items.size() != 0) $fatal(1, "%s: histogram updates missing", j.name);
    end
    if (record_expect.size() != 0) $fatal(1, "%s: read records missing", j.name);
    if (dump_expect.size() != 0) $fatal(1, "%s: window dumps missing", j.name);
    if (seen_strays != expected_strays) begin
      $fatal(1, "%s: %0d stray beats counted, %0d expected", j.name, seen_strays, expected_strays);
    end
    if (seen_taken != expected_taken) begin
      $fatal(1, "%s: %0d beats taken, %0d expected", j.name, seen_taken, expected_taken);
    end
    if (!job_stopped && reads_done != reads) begin
      $fatal(1, "%s: %0d reads done of %0d", j.name, reads_done, reads);
    end
    foreach (j.pages[p]) begin
      if (page_done.exists(p) && j.pages[p].order != OrderBisecting) begin
        if (page_sum_a[p] != longint'(j.pages[p].population[0]) ||
            page_sum_b[p] != longint'(j.pages[p].population[1])) begin
          $fatal(1, "%s: page %0d bins sum to %0d/%0d, populations %0d/%0d", j.name, p,
                 page_sum_a[p], page_sum_b[p], j.pages[p].population[0], j.pages[p].population[1]);
        end
      end
    end
    $display(
        "%-28s reads %4d  updates %4d  records %4d  dumps %2d  strays %3d  hold %6d cycles %0d",
        j.name, reads_done, updates_checked, records_checked, dumps_checked, seen_strays,
        dout_hold_cycles, cycle - start);
    job = null;
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  function automatic job_c plain_job(string name, int pages, int beats, int levels, int repeats,
                                     order_e order, int first_offset, int step, profile_e profile);
    job_c j;
    j = new(name);
    for (int p = 0; p < pages; p++) begin
      j.pages.push_back(new_page(p, beats, levels, repeats, order, first_offset, step, profile));
    end
    return j;
  endfunction

  function automatic void set_capture(job_c j, bit classify, bit window, int window_start,
                                      bit records);
    foreach (j.pages[p]) begin
      j.pages[p].classify     = classify;
      j.pages[p].window       = window;
      j.pages[p].window_start = window_start;
      j.pages[p].records      = records;
    end
  endfunction

  function automatic void stress(job_c j);
    j.gap_permille          = 150;
    j.dout_gap_max          = 6;
    j.update_stall_permille = 400;
    j.record_stall_permille = 400;
    j.window_stall_permille = 300;
  endfunction

  longint hist_a_saved[257];
  longint hist_b_saved[257];

  task automatic save_hist();
    hist_a_saved = job_hist_a;
    hist_b_saved = job_hist_b;
  endtask

  task automatic same_hist(string what);
    foreach (job_hist_a[b]) begin
      if (job_hist_a[b] != hist_a_saved[b] || job_hist_b[b] != hist_b_saved[b]) begin
        $fatal(1, "%s: bin %0d differs, %0d/%0d against %0d/%0d", what, b, job_hist_a[b],
               job_hist_b[b], hist_a_saved[b], hist_b_saved[b]);
      end
    end
  endtask

  // Every class A and B cell of the job in one bin, class other never in the histogram
  task automatic expect_one_bin(job_c j, int bin);
    longint cells;
    cells = 0;
    foreach (j.pages[p]) begin
      cells += longint'(j.pages[p].population[0]) + longint'(j.pages[p].population[1]);
    end
    foreach (job_hist_a[b]) begin
      if (job_hist_a[b] + job_hist_b[b] != ((b == bin) ? cells : 0)) begin
        $fatal(1, "%s: bin %0d holds %0d", j.name, b, job_hist_a[b] + job_hist_b[b]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic case_erased();
    job_c j;
    for (int o = 0; o < 2; o++) begin
      order_e order;
      order = (o == 0) ? OrderAscending : OrderDescending;
      j = plain_job(
          o == 0 ? "erased ascending" : "erased descending",
          3,
          64,
          5,
          1,
          order,
          o == 0 ? -10 : 10,
          5,
          ProfileErased
      );
      set_capture(j, 1'b1, 1'b0, 0, 1'b1);
      foreach (j.pages[p]) j.pages[p].polarity = 1'b1;
      run_job(j);
      // Every cell conducts at the first level, so it is binned there in both orders
      expect_one_bin(j, -10 + 128);
    end
  endtask

  task automatic case_last_level();
    job_c j;
    j = plain_job("last level ascending", 2, 33, 6, 1, OrderAscending, -3, 2, ProfileLastLevel);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    run_job(j);
    expect_one_bin(j, 7 + 128);
    j = plain_job("last level descending", 2, 33, 6, 1, OrderDescending, 7, 2, ProfileLastLevel);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    run_job(j);
    expect_one_bin(j, -3 + 128);
  endtask

  task automatic case_nonmonotonic();
    job_c j;
    for (int o = 0; o < 2; o++) begin
      order_e order;
      order = (o == 0) ? OrderAscending : OrderDescending;
      j = plain_job(
          o == 0 ? "runs ascending" : "runs descending",
          2,
          24,
          7,
          2,
          order,
          o == 0 ? -9 : 9,
          3,
          ProfileRuns
      );
      foreach (j.pages[p]) begin
        // One run with noise at either end, or two separate runs
        for (int c = 0; c < j.pages[p].beats * Cells; c++) begin
          int lo;
          int hi;
          lo = int'($urandom_range(0, 6));
          hi = lo + int'($urandom_range(0, 6 - lo));
          j.pages[p].level_mask[c] = '0;
          for (int i = lo; i <= hi; i++) j.pages[p].level_mask[c][i] = 1'b1;
          case (c % 4)
            1: if (lo > 1) j.pages[p].level_mask[c][lo-2] = 1'b1;
            2: if (hi < 5) j.pages[p].level_mask[c][hi+2] = 1'b1;
            3: j.pages[p].level_mask[c] ^= 16'($urandom);
            default: ;
          endcase
        end
        j.pages[p].noise_permille = 60;
      end
      set_capture(j, 1'b1, 1'b0, 0, 1'b1);
      run_job(j);
    end
  endtask

  task automatic case_same_histogram();
    job_c asc;
    job_c desc;
    asc = plain_job("noiseless ascending", 1, 40, 9, 1, OrderAscending, -20, 5, ProfileThreshold);
    desc = plain_job("noiseless descending", 1, 40, 9, 1, OrderDescending, 20, 5, ProfileThreshold);
    desc.pages[0].threshold = asc.pages[0].threshold;
    desc.pages[0].cls = asc.pages[0].cls;
    set_capture(asc, 1'b1, 1'b0, 0, 1'b0);
    set_capture(desc, 1'b1, 1'b0, 0, 1'b0);
    run_job(asc);
    save_hist();
    run_job(desc);
    same_hist("ascending and descending");
  endtask

  task automatic case_toggles();
    job_c j;
    for (int o = 0; o < 3; o++) begin
      order_e order;
      order = (o == 0) ? OrderAscending : ((o == 1) ? OrderDescending : OrderBisecting);
      j = plain_job(
          o == 0 ? "repeats ascending" : (o == 1 ? "repeats descending" : "repeats bisecting"),
          2,
          20,
          4,
          3,
          order,
          o == 1 ? 6 : -6,
          4,
          ProfileThreshold
      );
      foreach (j.pages[p]) j.pages[p].noise_permille = 150;
      set_capture(j, o != 2, 1'b0, 0, 1'b1);
      if (o == 2) j.wait_done = 1'b1;
      run_job(j);
    end
  endtask

  task automatic case_repeat_rule();
    job_c j;
    j = plain_job("repeat rule ascending", 1, 10, 3, 2, OrderAscending, 9, 1, ProfileRepeatCase);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    run_job(j);
    expect_one_bin(j, 10 + 128);
    j = plain_job("repeat rule descending", 1, 10, 3, 2, OrderDescending, 11, 1, ProfileRepeatCase);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    run_job(j);
    expect_one_bin(j, 10 + 128);
  endtask

  task automatic case_windows();
    job_c j;
    // Window at the start, cells conduct on one page and not on the next
    j = plain_job("window at start", 3, 300, 4, 1, OrderAscending, -6, 4, ProfileRuns);
    j.pages[0].profile = ProfileErased;
    j.pages[1].profile = ProfileThreshold;
    foreach (j.pages[1].threshold[c]) j.pages[1].threshold[c] = 100;
    set_capture(j, 1'b1, 1'b1, 0, 1'b1);
    stress(j);
    run_job(j);
    // Window at the end, descending with repeats
    j = plain_job("window at end", 3, 301, 3, 2, OrderDescending, 6, 4, ProfileRuns);
    j.pages[1].profile = ProfileThreshold;
    foreach (j.pages[1].threshold[c]) j.pages[1].threshold[c] = 100;
    j.pages[2].profile = ProfileErased;
    foreach (j.pages[p]) j.pages[p].noise_permille = 50;
    set_capture(j, 1'b0, 1'b1, 301 - WindowBeats, 1'b1);
    run_job(j);
  endtask

  task automatic case_slow_dump();
    job_c j;
    j = plain_job("window slow writer", 4, WindowBeats, 1, 1, OrderDescending, 0, 1, ProfileRuns);
    set_capture(j, 1'b0, 1'b1, 0, 1'b0);
    j.window_stall_permille = 800;
    run_job(j);
  endtask

  task automatic case_slow_consumers();
    job_c j;
    j = plain_job("slow update and record", 3, 3, 4, 2, OrderDescending, 6, 2, ProfileThreshold);
    foreach (j.pages[p]) j.pages[p].noise_permille = 200;
    set_capture(j, 1'b1, 1'b0, 0, 1'b1);
    j.update_stall_permille = 950;
    j.record_stall_permille = 950;
    j.set_hold_cycles       = 40;
    run_job(j);
  endtask

  task automatic case_odd_lengths();
    job_c j;
    int   lengths[6] = '{1, 2, 3, 5, 17, 33};
    foreach (lengths[l]) begin
      j = plain_job(
          $sformatf(
              "length %0d", lengths[l]
          ),
          3,
          lengths[l],
          3,
          2,
          (l % 2 == 1) ? OrderDescending : OrderAscending,
          (l % 2 == 1) ? 5 : -5,
          5,
          ProfileThreshold
      );
      foreach (j.pages[p]) j.pages[p].noise_permille = 100;
      set_capture(j, l > 2, 1'b0, 0, 1'b1);
      if (l == 4) stress(j);
      run_job(j);
    end
  endtask

  task automatic case_full_page();
    job_c j;
    j = plain_job("full page", 1, PageBeatsMax, 2, 1, OrderAscending, -1, 2, ProfileThreshold);
    set_capture(j, 1'b1, 1'b1, PageBeatsMax - WindowBeats, 1'b1);
    run_job(j);
  endtask

  task automatic case_strays();
    job_c j;
    j = plain_job("stray beats", 2, 9, 3, 1, OrderAscending, 0, 1, ProfileThreshold);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    j.stray_permille = 300;
    j.dout_gap_max   = 10;
    run_job(j);
  endtask

  task automatic case_faults();
    job_c j;
    j = plain_job("early last", 2, 260, 3, 1, OrderAscending, 0, 1, ProfileThreshold);
    set_capture(j, 1'b1, 1'b1, 3, 1'b1);
    j.fault      = FaultEarlyLast;
    j.fault_read = 4;
    j.fault_beat = 100;
    run_job(j);
    j = plain_job("late last", 2, 20, 3, 1, OrderDescending, 0, 1, ProfileThreshold);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    j.fault      = FaultLateLast;
    j.fault_read = 2;
    j.fault_beat = 3;
    run_job(j);
    j = plain_job("last on first beat", 1, 20, 3, 1, OrderAscending, 0, 1, ProfileThreshold);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    j.fault      = FaultEarlyLast;
    j.fault_read = 1;
    j.fault_beat = 0;
    run_job(j);
    j = plain_job("stop in burst", 2, 40, 3, 2, OrderDescending, 3, 1, ProfileThreshold);
    set_capture(j, 1'b1, 1'b0, 0, 1'b1);
    j.fault      = FaultStop;
    j.fault_read = 7;
    j.fault_beat = 17;
    run_job(j);
    // A slow stop holds the next DOUT until the stop, since the job has failed
    j = plain_job("early last, slow stop", 2, 20, 3, 1, OrderAscending, 0, 1, ProfileThreshold);
    set_capture(j, 1'b1, 1'b0, 0, 1'b1);
    j.fault      = FaultEarlyLast;
    j.fault_read = 1;
    j.fault_beat = 9;
    j.stop_delay = 60;
    run_job(j);
    // DOUT taken while beats are still expected, in the cycle of a beat and after it
    j = plain_job("cut after beats", 2, 20, 3, 1, OrderAscending, 0, 1, ProfileThreshold);
    set_capture(j, 1'b1, 1'b0, 0, 1'b1);
    j.fault      = FaultCut;
    j.fault_read = 2;
    j.fault_beat = 5;
    j.stop_delay = 30;
    run_job(j);
    j = plain_job("cut before beats", 2, 20, 3, 1, OrderDescending, 0, 1, ProfileThreshold);
    set_capture(j, 1'b0, 1'b0, 0, 1'b1);
    j.fault        = FaultCut;
    j.fault_read   = 1;
    j.fault_beat   = 0;
    j.dout_gap_max = 3;
    j.stop_delay   = 30;
    run_job(j);
    // Work after a stop starts clean
    j = plain_job("after stop", 2, 40, 3, 2, OrderDescending, 3, 1, ProfileThreshold);
    set_capture(j, 1'b1, 1'b0, 0, 1'b1);
    run_job(j);
  endtask

  task automatic case_random(int count);
    for (int r = 0; r < count; r++) begin
      job_c   j;
      order_e order;
      int     beats;
      int     levels;
      int     step;
      int     first;
      int     choice;
      choice = $urandom_range(0, 9);
      order  = (choice < 4) ? OrderAscending : ((choice < 8) ? OrderDescending : OrderBisecting);
      beats  = chance(500) ? int'($urandom_range(1, 20)) : int'($urandom_range(21, 90));
      levels = int'($urandom_range(1, 6));
      step   = int'($urandom_range(1, 40));
      if ((levels - 1) * step > 255) begin
        step = 1;
      end
      // Lowest visited offset, every visited offset inside -128 to 127
      first = -128 + int'($urandom_range(0, 255 - (levels - 1) * step));
      j = plain_job(
          $sformatf(
              "random %0d", r
          ),
          int'($urandom_range(
              1, 3
          )),
          beats,
          levels,
          int'($urandom_range(
              1, 3
          )),
          order,
          (order == OrderDescending) ? first + (levels - 1) * step : first,
          step,
          chance(
              500) ? ProfileThreshold : ProfileRuns
      );
      foreach (j.pages[p]) begin
        j.pages[p].noise_permille = int'($urandom_range(0, 100));
        j.pages[p].polarity       = 1'($urandom);
        for (int c = 0; c < beats * Cells; c++) begin
          j.pages[p].threshold[c] = first - 1 + int'($urandom_range(0, levels * step + 2));
        end
      end
      set_capture(j, (order != OrderBisecting) && chance(500), 1'b0, 0, chance(700));
      if (chance(500)) stress(j);
      j.wait_done       = (order == OrderBisecting);
      j.set_hold_cycles = chance(300) ? int'($urandom_range(1, 30)) : 0;
      if (chance(150)) begin
        j.fault      = fault_e'($urandom_range(1, 3));
        j.fault_read = int'($urandom_range(0, j.pages.size() * levels));
        case (j.fault)
          FaultLateLast:  j.fault_beat = int'($urandom_range(1, 3));
          FaultEarlyLast: j.fault_beat = int'($urandom_range(0, beats - 1)) - 1;
          default:        j.fault_beat = int'($urandom_range(0, beats - 1));
        endcase
        if (j.fault == FaultEarlyLast && j.fault_beat < 0) j.fault = FaultNone;
      end
      if ($test$plusargs("trace")) begin
        $display("%s: order %0d beats %0d levels %0d repeats %0d fault %0d read %0d beat %0d",
                 j.name, order, beats, levels, j.pages[0].repeats, j.fault, j.fault_read,
                 j.fault_beat);
      end
      run_job(j);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    void'($urandom(Seed));
    class_load_at = '{-1, -1};
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (5) @(posedge clk);

    case_erased();
    case_last_level();
    case_nonmonotonic();
    case_same_histogram();
    case_toggles();
    case_repeat_rule();
    case_windows();
    case_odd_lengths();
    case_slow_dump();
    case_slow_consumers();
    case_strays();
    case_faults();
    case_full_page();
    case_random(60);

    if (stall_cycles != 0) $fatal(1, "%0d stall cycles", stall_cycles);
    $display("largest read_done latency: %0d cycles, %0d with class maps", latency_max,
             latency_max_class);
    $display("PASS delta");
    $finish;
  end

  // Cycle watchdog over the whole run
  initial begin
    #(64'd200_000_000);
    $fatal(1, "watchdog expired");
  end

endmodule
