// =============================================================================
// tb_writer.sv
// Unit testbench of the result writer
// =============================================================================

`timescale 1ns / 1ps

module tb_writer;
  import ryg_pkg::*;

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  localparam longint unsigned Seed = 64'h5259_4752_5752_0001;
  localparam longint unsigned WatchdogCycles = 1_000_000;
  localparam longint unsigned JobWatchdogCycles = 60_000;
  localparam int unsigned RandomJobs = 16;
  localparam int unsigned ClockHalfPeriod = 5;

  // Host memory layout
  localparam longint unsigned HistOffset = 'h100;
  localparam longint unsigned BlockOffset = 'h1000;
  localparam longint unsigned WindowBytes = 20480;
  localparam longint unsigned RecordBytes = 64;
  localparam int unsigned WindowWords = 256;
  localparam int unsigned BeatsPerWord = 10;
  localparam int unsigned DumpBeats = 2560;
  localparam int unsigned HistBeats = 257;
  localparam int unsigned JobBeats = 22;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned MaxHistOutstanding = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(ClockHalfPeriod) clk = ~clk;

  longint unsigned job_start_cycle = 0;
  string           job_name = "";

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WatchdogCycles) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
    if (cycle - job_start_cycle == JobWatchdogCycles) begin
      $fatal(1, "%s: job watchdog expired at cycle %0d", job_name, cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Random numbers, one generator for every simulator
  // ---------------------------------------------------------------------------
  longint unsigned random_state = Seed;

  function automatic longint unsigned random64();
    longint unsigned mixed;
    random_state = random_state + 64'h9E37_79B9_7F4A_7C15;
    mixed = random_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic int unsigned random_range(input int unsigned low, input int unsigned high);
    longint unsigned span;
    span = longint'(high) - longint'(low) + 1;
    return low + int'(random64() % span);
  endfunction

  function automatic bit random_percent(input int unsigned percent);
    return random_range(0, 99) < percent;
  endfunction

  function automatic logic [1023:0] random_wide();
    logic [1023:0] bits;
    for (int unsigned word = 0; word < 16; word++) begin
      bits[64*word+:64] = random64();
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              regs_engine_abort = 1'b0;
  logic                              queue_wr_job_active;
  logic                              dlt_wr_record_valid;
  logic                              wr_dlt_record_ready;
  read_record_t                      dlt_wr_record;
  logic                              dlt_wr_window_valid;
  logic                              wr_dlt_window_ready;
  logic                              dlt_wr_window_buffer;
  logic         [   AxiAddrBits-1:0] dlt_wr_window_addr;
  logic                              wr_dlt_window_done;
  logic                              wr_dlt_window_read_valid;
  logic                              wr_dlt_window_read_buffer;
  logic         [WindowAddrBits-1:0] wr_dlt_window_read_addr;
  logic         [WindowWordBits-1:0] dlt_wr_window_read_data;
  logic                              sweep_wr_page_valid;
  logic                              wr_sweep_page_ready;
  page_record_t                      sweep_wr_page;
  logic                              sweep_wr_job_valid;
  logic                              wr_sweep_job_ready;
  job_end_t                          sweep_wr_job;
  llr_result_t                       llr_wr_result;
  logic                              wr_hist_read_valid;
  logic                              hist_wr_read_ready;
  logic         [   BinAddrBits-1:0] wr_hist_read_bin;
  logic                              hist_wr_read_data_valid;
  bin_pair_t                         hist_wr_read_data;
  logic                              wr_hist_release;
  logic                              wr_queue_cmpl_valid;
  cmpl_t                             wr_queue_cmpl;
  logic         [     AxiIdBits-1:0] axi_awid;
  logic         [   AxiAddrBits-1:0] axi_awaddr;
  logic         [    AxiLenBits-1:0] axi_awlen;
  logic         [               2:0] axi_awsize;
  logic         [               1:0] axi_awburst;
  logic         [               3:0] axi_awcache;
  logic         [               2:0] axi_awprot;
  logic                              axi_awvalid;
  logic                              axi_awready;
  logic         [   AxiDataBits-1:0] axi_wdata;
  logic         [               7:0] axi_wstrb;
  logic                              axi_wlast;
  logic                              axi_wvalid;
  logic                              axi_wready;
  logic         [     AxiIdBits-1:0] axi_bid;
  logic         [               1:0] axi_bresp;
  logic                              axi_bvalid;
  logic                              axi_bready;
  logic                              wr_regs_busy;

  ryg_result_writer u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_engine_abort        (regs_engine_abort),
      .queue_wr_job_active      (queue_wr_job_active),
      .dlt_wr_record_valid      (dlt_wr_record_valid),
      .wr_dlt_record_ready      (wr_dlt_record_ready),
      .dlt_wr_record            (dlt_wr_record),
      .dlt_wr_window_valid      (dlt_wr_window_valid),
      .wr_dlt_window_ready      (wr_dlt_window_ready),
      .dlt_wr_window_buffer     (dlt_wr_window_buffer),
      .dlt_wr_window_addr       (dlt_wr_window_addr),
      .wr_dlt_window_done       (wr_dlt_window_done),
      .wr_dlt_window_read_valid (wr_dlt_window_read_valid),
      .wr_dlt_window_read_buffer(wr_dlt_window_read_buffer),
      .wr_dlt_window_read_addr  (wr_dlt_window_read_addr),
      .dlt_wr_window_read_data  (dlt_wr_window_read_data),
      .sweep_wr_page_valid      (sweep_wr_page_valid),
      .wr_sweep_page_ready      (wr_sweep_page_ready),
      .sweep_wr_page            (sweep_wr_page),
      .sweep_wr_job_valid       (sweep_wr_job_valid),
      .wr_sweep_job_ready       (wr_sweep_job_ready),
      .sweep_wr_job             (sweep_wr_job),
      .llr_wr_result            (llr_wr_result),
      .wr_hist_read_valid       (wr_hist_read_valid),
      .hist_wr_read_ready       (hist_wr_read_ready),
      .wr_hist_read_bin         (wr_hist_read_bin),
      .hist_wr_read_data_valid  (hist_wr_read_data_valid),
      .hist_wr_read_data        (hist_wr_read_data),
      .wr_hist_release          (wr_hist_release),
      .wr_queue_cmpl_valid      (wr_queue_cmpl_valid),
      .wr_queue_cmpl            (wr_queue_cmpl),
      .axi_awid                 (axi_awid),
      .axi_awaddr               (axi_awaddr),
      .axi_awlen                (axi_awlen),
      .axi_awsize               (axi_awsize),
      .axi_awburst              (axi_awburst),
      .axi_awcache              (axi_awcache),
      .axi_awprot               (axi_awprot),
      .axi_awvalid              (axi_awvalid),
      .axi_awready              (axi_awready),
      .axi_wdata                (axi_wdata),
      .axi_wstrb                (axi_wstrb),
      .axi_wlast                (axi_wlast),
      .axi_wvalid               (axi_wvalid),
      .axi_wready               (axi_wready),
      .axi_bid                  (axi_bid),
      .axi_bresp                (axi_bresp),
      .axi_bvalid               (axi_bvalid),
      .axi_bready               (axi_bready),
      .wr_regs_busy             (wr_regs_busy)
  );

  // ---------------------------------------------------------------------------
  // AXI write slave with a memory image
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    bit              error;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
  } response_t;

  typedef struct {
    logic [63:0] data;
    bit          last;
  } w_beat_t;

  typedef enum {
    SlaveFree,
    SlaveAwAfterW,
    SlaveAwAfterWlast,
    SlaveWAfterAw
  } slave_order_e;

  burst_t                 w_queue                [$];
  w_beat_t                w_early                [$];
  response_t              b_queue                [$];
  logic            [63:0] memory                 [longint unsigned];
  int unsigned            memory_writes          [longint unsigned];
  int unsigned            slave_outstanding = 0;
  int unsigned            w_beat = 0;
  int unsigned            aw_ready_percent = 100;
  int unsigned            w_ready_percent = 100;
  int unsigned            b_delay_min = 1;
  int unsigned            b_delay_max = 4;
  bit                     error_enabled = 1'b0;
  longint unsigned        error_low = 0;
  longint unsigned        error_high = 0;
  bit                     decerr_next = 1'b0;
  int unsigned            error_responses = 0;
  int unsigned            w_fires = 0;
  int unsigned            aw_fires = 0;
  longint unsigned        first_w_cycle = 0;
  longint unsigned        last_b_due = 0;
  slave_order_e           slave_order = SlaveFree;
  int unsigned            early_beats = 0;

  // A beat applied to the oldest accepted burst that still owes beats
  task automatic take_beat(input logic [63:0] data, input bit last);
    longint unsigned addr;
    longint unsigned due;
    addr = w_queue[0].addr + 8 * longint'(w_beat);
    memory[addr] = data;
    if (memory_writes.exists(addr)) begin
      memory_writes[addr] = memory_writes[addr] + 1;
    end else begin
      memory_writes[addr] = 1;
    end
    if (last != (w_beat == w_queue[0].len)) begin
      $fatal(1, "wlast %0b on beat %0d of a %0d-beat burst", last, w_beat, w_queue[0].len + 1);
    end
    if (w_beat == w_queue[0].len) begin
      due = cycle + longint'(random_range(b_delay_min, b_delay_max));
      if (due < last_b_due) begin
        due = last_b_due;
      end
      last_b_due = due;
      if (w_queue[0].error) begin
        b_queue.push_back('{due: due, resp: decerr_next ? 2'b11 : 2'b10});
        decerr_next = !decerr_next;
      end else begin
        b_queue.push_back('{due: due, resp: 2'b00});
      end
      void'(w_queue.pop_front());
      w_beat = 0;
    end else begin
      w_beat = w_beat + 1;
    end
  endtask

  function automatic bit early_burst_whole();
    foreach (w_early[index]) begin
      if (w_early[index].last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin : axi_slave
    burst_t burst;
    bit     w_fired;
    bit     aw_fired;
    bit     aw_allowed;
    bit     w_allowed;
    if (!rst_n) begin
      w_queue.delete();
      w_early.delete();
      b_queue.delete();
      slave_outstanding = 0;
      w_beat = 0;
      last_b_due = 0;
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_bresp   <= 2'b00;
      axi_bid     <= '0;
    end else begin
      // Data first. A beat that finds no accepted burst owing beats, its own AW
      // in the same cycle included, is held until that AW is taken below.
      w_fired  = axi_wvalid && axi_wready;
      aw_fired = axi_awvalid && axi_awready;
      if (w_fired) begin
        if (axi_wstrb != 8'hFF) begin
          $fatal(1, "wstrb %h is not all ones", axi_wstrb);
        end
        if (w_fires == 0) begin
          first_w_cycle = cycle;
        end
        w_fires = w_fires + 1;
        if (w_fires == DumpBeats) begin
          dump_last_cycle = cycle;
        end
        if (w_queue.size() == 0) begin
          w_early.push_back('{data: axi_wdata, last: axi_wlast});
          early_beats = early_beats + 1;
        end else begin
          take_beat(axi_wdata, axi_wlast);
        end
      end

      // Address
      if (aw_fired) begin
        if ((axi_awlen > 15) || (axi_awsize != 3'd3) || (axi_awburst != 2'b01)
            || (axi_awcache != 4'b0011) || (axi_awprot != 3'd0) || (axi_awid != '0)) begin
          $fatal(1, "AW fields len %0d size %0d burst %0d cache %h prot %0d id %0d", axi_awlen,
                 axi_awsize, axi_awburst, axi_awcache, axi_awprot, axi_awid);
        end
        if (axi_awaddr[2:0] != 3'd0) begin
          $fatal(1, "AW address %h not 8-byte aligned", axi_awaddr);
        end
        if ((longint'(axi_awaddr[11:0]) + 8 * (longint'(axi_awlen) + 1)) > 4096) begin
          $fatal(1, "AW address %h length %0d crosses 4 KB", axi_awaddr, axi_awlen);
        end
        slave_outstanding = slave_outstanding + 1;
        if (slave_outstanding > MaxOutstanding) begin
          $fatal(1, "more than %0d write bursts outstanding", MaxOutstanding);
        end
        burst.addr = longint'(axi_awaddr);
        burst.len = int'(axi_awlen);
        burst.error = error_enabled && (burst.addr <= error_high)
                    && (burst.addr + 8 * longint'(burst.len) >= error_low);
        w_queue.push_back(burst);
        aw_fires = aw_fires + 1;
        while ((w_early.size() != 0) && (w_queue.size() != 0)) begin
          take_beat(w_early[0].data, w_early[0].last);
          void'(w_early.pop_front());
        end
      end

      // Responses in order, each held until taken
      if (axi_bvalid && axi_bready) begin
        if (axi_bresp[1]) begin
          error_responses = error_responses + 1;
        end
        void'(b_queue.pop_front());
        slave_outstanding = slave_outstanding - 1;
      end
      if (!(axi_bvalid && !axi_bready)) begin
        if ((b_queue.size() != 0) && (b_queue[0].due <= cycle)) begin
          axi_bvalid <= 1'b1;
          axi_bresp  <= b_queue[0].resp;
        end else begin
          axi_bvalid <= 1'b0;
        end
      end

      // Ready of an ordered slave. The W beat on the bus belongs to the burst
      // on AW when no accepted burst still owes beats.
      aw_allowed = 1'b1;
      w_allowed  = 1'b1;
      case (slave_order)
        SlaveAwAfterW: begin
          aw_allowed = (w_early.size() != 0) || (axi_wvalid && !w_fired && (w_queue.size() == 0));
        end
        SlaveAwAfterWlast: aw_allowed = early_burst_whole();
        SlaveWAfterAw: w_allowed = (w_queue.size() != 0) || (axi_awvalid && !aw_fired);
        default: ;
      endcase
      axi_awready <= aw_allowed && random_percent(aw_ready_percent);
      axi_wready  <= w_allowed && random_percent(w_ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Delta engine window buffers and read port
  // ---------------------------------------------------------------------------
  int unsigned                      buffer_tag          [2];
  bit                               buffer_busy         [2];
  bit                               window_pending      [$];
  int unsigned                      window_dones = 0;
  int unsigned                      window_requests = 0;
  logic                             read_s1_valid;
  logic                             read_s1_buffer;
  logic        [WindowAddrBits-1:0] read_s1_addr;

  function automatic logic [63:0] window_beat(input int unsigned tag, input int unsigned word,
                                              input int unsigned part);
    logic [15:0] mix;
    mix = 16'(tag * 31 + word * 7 + part * 3) ^ 16'h5A5A;
    return {16'(tag), 16'(word), 16'(part), mix};
  endfunction

  function automatic logic [WindowWordBits-1:0] window_word(input int unsigned tag,
                                                            input int unsigned word);
    logic [WindowWordBits-1:0] data;
    for (int unsigned part = 0; part < BeatsPerWord; part++) begin
      data[64*part+:64] = window_beat(tag, word, part);
    end
    return data;
  endfunction

  always @(posedge clk or negedge rst_n) begin : window_port
    if (!rst_n) begin
      read_s1_valid           <= 1'b0;
      read_s1_buffer          <= 1'b0;
      read_s1_addr            <= '0;
      dlt_wr_window_read_data <= '0;
    end else begin
      if (wr_dlt_window_read_valid) begin
        if ((window_pending.size() == 0) || (window_pending[0] != wr_dlt_window_read_buffer)) begin
          $fatal(1, "window read of buffer %0d, which is not the oldest request",
                 wr_dlt_window_read_buffer);
        end
      end
      if (wr_dlt_window_done) begin
        if (window_pending.size() == 0) begin
          $fatal(1, "window done with no request held");
        end
        // A returned buffer may be overwritten at once, so later read data is garbage
        buffer_busy[window_pending[0]] = 1'b0;
        buffer_tag[window_pending[0]]  = 32'hFFFF_0000 | 32'(random64());
        void'(window_pending.pop_front());
        window_dones = window_dones + 1;
      end

      // Data two cycles after the read, anything else in between
      read_s1_valid  <= wr_dlt_window_read_valid;
      read_s1_buffer <= wr_dlt_window_read_buffer;
      read_s1_addr   <= wr_dlt_window_read_addr;
      if (read_s1_valid) begin
        dlt_wr_window_read_data <= window_word(buffer_tag[read_s1_buffer], int'(read_s1_addr));
      end else begin
        dlt_wr_window_read_data <= {10{random64()}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram read port
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned     bin;
    longint unsigned due;
  } hist_read_t;

  hist_read_t      hist_queue               [$];
  longint unsigned hist_last_due = 0;
  int unsigned     hist_tag = 0;
  int unsigned     hist_ready_percent = 100;
  int unsigned     hist_latency_max = 3;
  int unsigned     hist_reads = 0;
  int unsigned     releases = 0;

  function automatic bin_pair_t hist_pair(input int unsigned tag, input int unsigned bin);
    bin_pair_t pair;
    pair.a = 32'(tag * 65537 + bin * 97 + 11);
    pair.b = ~32'(tag * 4099 + bin * 13);
    return pair;
  endfunction

  always @(posedge clk or negedge rst_n) begin : hist_port
    longint unsigned due;
    if (!rst_n) begin
      hist_queue.delete();
      hist_last_due = 0;
      hist_wr_read_ready      <= 1'b0;
      hist_wr_read_data_valid <= 1'b0;
      hist_wr_read_data       <= '0;
    end else begin
      if (wr_hist_read_valid && hist_wr_read_ready) begin
        if (hist_queue.size() >= MaxHistOutstanding) begin
          $fatal(1, "more than %0d histogram reads outstanding", MaxHistOutstanding);
        end
        due = cycle + longint'(random_range(1, hist_latency_max));
        if (due <= hist_last_due) begin
          due = hist_last_due + 1;
        end
        hist_last_due = due;
        hist_queue.push_back('{bin: int'(wr_hist_read_bin), due: due});
        hist_reads = hist_reads + 1;
      end
      if ((hist_queue.size() != 0) && (hist_queue[0].due <= cycle)) begin
        hist_wr_read_data_valid <= 1'b1;
        hist_wr_read_data       <= hist_pair(hist_tag, hist_queue[0].bin);
        void'(hist_queue.pop_front());
      end else begin
        hist_wr_read_data_valid <= 1'b0;
        hist_wr_read_data       <= bin_pair_t'(random64());
      end
      hist_wr_read_ready <= random_percent(hist_ready_percent);
      if (wr_hist_release) begin
        releases = releases + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  cmpl_t       completions                [$];
  int unsigned releases_at_completion = 0;

  always @(posedge clk) begin : completion_monitor
    if (rst_n && wr_queue_cmpl_valid) begin
      if (!queue_wr_job_active) begin
        $fatal(1, "completion with no active job");
      end
      if ((slave_outstanding != 0) || axi_bvalid || axi_awvalid || axi_wvalid
          || (b_queue.size() != 0) || (w_queue.size() != 0)) begin
        $fatal(1, "completion before the last write response");
      end
      if (w_early.size() != 0) begin
        $fatal(1, "completion with %0d W beats that never had their AW", w_early.size());
      end
      completions.push_back(wr_queue_cmpl);
      releases_at_completion = releases;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected memory image
  // ---------------------------------------------------------------------------
  logic [63:0] expected          [longint unsigned];
  bit          forbidden         [longint unsigned];
  logic [63:0] alternative       [longint unsigned];
  bit          abort_seen = 1'b0;

  task automatic expect_beat(input longint unsigned addr, input logic [63:0] data);
    if (abort_seen) begin
      forbidden[addr] = 1'b1;
    end else begin
      expected[addr] = data;
    end
  endtask

  function automatic logic [63:0] pair32(input longint unsigned low, input longint unsigned high);
    return {high[31:0], low[31:0]};
  endfunction

  task automatic expect_read_record(input read_record_t record);
    longint unsigned addr;
    logic [63:0] beat[8];
    addr = longint'(record.ctx.page_addr) + (record.ctx.window ? WindowBytes : 0)
         + RecordBytes + RecordBytes * longint'(record.ctx.read_index);
    beat[0] = longint'(record.ctx.page_index) | (longint'(record.ctx.read_index) << 16)
            | (longint'({56'b0, record.ctx.level}) << 32)
            | (longint'(record.ctx.repeat_index) << 40);
    beat[1] = pair32(record.counts.conducting, record.counts.flip_backs);
    beat[2] = pair32(record.counts.toggles, 0);
    beat[3] = pair32(record.counts.binned_a, record.counts.binned_b);
    beat[4] = pair32(record.counts.last_a, record.counts.last_b);
    beat[5] = pair32(record.counts.above_a, record.counts.above_b);
    beat[6] = pair32(record.counts.binned_other, record.counts.last_other);
    beat[7] = pair32(record.counts.above_other, 0);
    for (int unsigned index = 0; index < 8; index++) begin
      expect_beat(addr + 8 * index, beat[index]);
    end
  endtask

  task automatic expect_page_record(input page_record_t page);
    logic [63:0] beat[8];
    beat[0] = longint'(page.page_index) | (longint'(page.reads) << 16) | (longint'(page.row) << 32);
    beat[1] = longint'({56'b0, page.bisect_level}) | (longint'(page.bisect_found) << 8);
    for (int unsigned index = 2; index < 8; index++) begin
      beat[index] = '0;
    end
    for (int unsigned index = 0; index < 8; index++) begin
      expect_beat(longint'(page.page_addr) + 8 * index, beat[index]);
    end
  endtask

  task automatic expect_window(input longint unsigned addr, input int unsigned tag);
    for (int unsigned word = 0; word < WindowWords; word++) begin
      for (int unsigned part = 0; part < BeatsPerWord; part++) begin
        expect_beat(addr + 8 * (BeatsPerWord * word + part), window_beat(tag, word, part));
      end
    end
  endtask

  task automatic expect_hist(input longint unsigned base, input int unsigned tag);
    for (int unsigned bin = 0; bin < HistBeats; bin++) begin
      expect_beat(base + HistOffset + 8 * bin, hist_pair(tag, bin));
    end
  endtask

  task automatic expect_job_record(input job_end_t job, input llr_result_t llr);
    logic [63:0] beat[JobBeats];
    bit used;
    used = job.llr && llr.valid;
    for (int unsigned index = 0; index < JobBeats; index++) begin
      beat[index] = '0;
    end
    beat[0] = longint'(job.job_id) | (longint'(job.status) << 16) | (longint'(job.set_index) << 20)
            | (longint'(job.set_used) << 21) | (longint'(job.held) << 22)
            | (longint'(job.saturated) << 23) | (longint'(used) << 24)
            | (longint'(job.bisect_found) << 25) | (longint'(job.pages_done) << 32);
    beat[1] = longint'(job.reads_done) | (longint'({56'b0, job.bisect_level}) << 32);
    if (used) begin
      beat[2] = longint'({56'b0, llr.valley});
      for (int unsigned level = 0; level < SoftCount; level++) begin
        beat[2] = beat[2] | (longint'(llr.soft_level[level]) << (8 * level + 8));
      end
      for (int unsigned region = 0; region < RegionCount; region++) begin
        beat[3+region/4] = beat[3+region/4] | (longint'(llr.llr[region]) << (16 * (region % 4)));
        beat[6+region]   = longint'(llr.sum_a[region]);
        beat[14+region]  = longint'(llr.sum_b[region]);
      end
      beat[5] = longint'(llr.zero_a) | (longint'(llr.zero_b) << 8);
    end
    for (int unsigned index = 0; index < JobBeats; index++) begin
      expect_beat(job.result_base + 8 * index, beat[index]);
    end
    // An error response that came back before the record was formed shows in its status
    if (job.status == StatusOk) begin
      alternative[job.result_base] = (beat[0] & ~(64'hF << 16))
                                   | (longint'(StatusAxiWriteError) << 16);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus on the writer's input channels
  // ---------------------------------------------------------------------------
  // Inputs change 1 ns after the edge, and ready is sampled on the edge
  int unsigned gap_max = 3;

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic gap();
    repeat (random_range(0, gap_max)) step();
  endtask

  task automatic send_record(input read_record_t record);
    dlt_wr_record_valid = 1'b1;
    dlt_wr_record       = record;
    forever begin
      @(posedge clk);
      if (wr_dlt_record_ready) break;
    end
    #1;
    dlt_wr_record_valid = 1'b0;
    dlt_wr_record       = read_record_t'($bits(read_record_t)'(random_wide()));
  endtask

  task automatic send_page(input page_record_t page);
    sweep_wr_page_valid = 1'b1;
    sweep_wr_page       = page;
    forever begin
      @(posedge clk);
      if (wr_sweep_page_ready) break;
    end
    #1;
    sweep_wr_page_valid = 1'b0;
  endtask

  task automatic send_window(input bit buffer, input longint unsigned addr, input int unsigned tag);
    while (buffer_busy[buffer]) step();
    buffer_busy[buffer]  = 1'b1;
    buffer_tag[buffer]   = tag;
    dlt_wr_window_valid  = 1'b1;
    dlt_wr_window_buffer = buffer;
    dlt_wr_window_addr   = AxiAddrBits'(addr);
    forever begin
      @(posedge clk);
      if (wr_dlt_window_ready) break;
    end
    window_pending.push_back(buffer);
    window_requests = window_requests + 1;
    #1;
    dlt_wr_window_valid = 1'b0;
  endtask

  task automatic send_job(input job_end_t job);
    sweep_wr_job_valid = 1'b1;
    sweep_wr_job       = job;
    forever begin
      @(posedge clk);
      if (wr_sweep_job_ready) break;
    end
    #1;
    sweep_wr_job_valid = 1'b0;
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    regs_engine_abort = 1'b1;
    @(negedge clk);
    regs_engine_abort = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  typedef enum {
    AbortOnBeats,
    AbortOnAwTaken,
    AbortOnAwWaiting,
    AbortOnWEarly
  } abort_mode_e;

  typedef struct {
    string           name;
    longint unsigned base;
    int unsigned     pages;
    int unsigned     reads;
    bit              records;
    bit              window;
    bit              hist_dump;
    bit              llr;
    bit              llr_valid;
    status_e         status;
    int              abort_after_beats;
    abort_mode_e     abort_mode;
    bit              abort_at_completion;
    bit              error;
    longint unsigned error_low;
    longint unsigned error_high;
    int unsigned     aw_ready_percent;
    int unsigned     w_ready_percent;
    slave_order_e    slave_order;
    int unsigned     b_delay_min;
    int unsigned     b_delay_max;
    int unsigned     hist_ready_percent;
    int unsigned     hist_latency_max;
    int unsigned     gap_max;
    bit              abort_idle_before;
    bit              reset_before;
    bit              check_full_rate;
    bit              check_outstanding;
  } job_cfg_t;

  int unsigned     job_tag = 1;
  int unsigned     outstanding_at_abort = 0;
  bit              job_done = 1'b0;
  longint unsigned dump_last_cycle = 0;

  function automatic job_cfg_t default_cfg(input string name, input longint unsigned base);
    job_cfg_t cfg;
    cfg.name = name;
    cfg.base = base;
    cfg.pages = 1;
    cfg.reads = 2;
    cfg.records = 1'b0;
    cfg.window = 1'b0;
    cfg.hist_dump = 1'b0;
    cfg.llr = 1'b0;
    cfg.llr_valid = 1'b0;
    cfg.status = StatusOk;
    cfg.abort_after_beats = -1;
    cfg.abort_mode = AbortOnBeats;
    cfg.abort_at_completion = 1'b0;
    cfg.error = 1'b0;
    cfg.error_low = 0;
    cfg.error_high = 0;
    cfg.aw_ready_percent = 70;
    cfg.w_ready_percent = 70;
    cfg.slave_order = SlaveFree;
    cfg.b_delay_min = 1;
    cfg.b_delay_max = 10;
    cfg.hist_ready_percent = 70;
    cfg.hist_latency_max = 3;
    cfg.gap_max = 3;
    cfg.abort_idle_before = 1'b0;
    cfg.reset_before = 1'b0;
    cfg.check_full_rate = 1'b0;
    cfg.check_outstanding = 1'b0;
    return cfg;
  endfunction

  function automatic llr_result_t make_llr(input int unsigned tag, input bit valid);
    llr_result_t llr;
    llr = llr_result_t'($bits(llr_result_t)'(random_wide()));
    llr.valley = 8'(tag * 5 - 60);
    llr.valid = valid;
    return llr;
  endfunction

  function automatic read_record_t make_record(input job_cfg_t cfg,
                                               input longint unsigned page_addr,
                                               input int unsigned page, input int unsigned read);
    read_record_t record;
    record = read_record_t'($bits(read_record_t)'(random_wide()));
    record.ctx.page_addr = AxiAddrBits'(page_addr);
    record.ctx.page_index = PageCountBits'(page);
    record.ctx.read_index = ReadIndexBits'(read);
    record.ctx.window = cfg.window;
    record.ctx.records = 1'b1;
    return record;
  endfunction

  function automatic longint unsigned block_bytes(input job_cfg_t cfg);
    return (cfg.window ? WindowBytes : 0)
         + (cfg.records ? RecordBytes * (1 + longint'(cfg.reads)) : 0);
  endfunction

  task automatic start_job();
    memory.delete();
    memory_writes.delete();
    expected.delete();
    forbidden.delete();
    alternative.delete();
    abort_seen = 1'b0;
    error_responses = 0;
    releases = 0;
    window_dones = 0;
    window_requests = 0;
    hist_reads = 0;
    w_fires = 0;
    aw_fires = 0;
    early_beats = 0;
    job_done = 1'b0;

    // The queue takes the next job at least one cycle after a completion
    repeat (random_range(1, 3)) step();
    queue_wr_job_active = 1'b1;
  endtask

  task automatic drive_sources(input job_cfg_t cfg);
    longint unsigned block;
    block = block_bytes(cfg);
    fork
      begin : records_thread
        if (cfg.records) begin
          for (int unsigned page = 0; page < cfg.pages; page++) begin
            for (int unsigned read = 0; read < cfg.reads; read++) begin
              read_record_t record;
              record = make_record(cfg, cfg.base + BlockOffset + page * block, page, read);
              gap();
              expect_read_record(record);
              send_record(record);
            end
          end
        end
      end
      begin : pages_thread
        if (cfg.records) begin
          for (int unsigned page = 0; page < cfg.pages; page++) begin
            page_record_t record;
            record = page_record_t'($bits(page_record_t)'(random_wide()));
            record.page_addr = AxiAddrBits'(cfg.base + BlockOffset + page * block
                                            + (cfg.window ? WindowBytes : 0));
            record.page_index = PageCountBits'(page);
            repeat (random_range(0, 20)) step();
            expect_page_record(record);
            send_page(record);
          end
        end
      end
      begin : window_thread
        if (cfg.window) begin
          for (int unsigned page = 0; page < cfg.pages; page++) begin
            int unsigned tag;
            tag = job_tag * 16 + page;
            gap();
            expect_window(cfg.base + BlockOffset + page * block, tag);
            send_window(page[0], cfg.base + BlockOffset + page * block, tag);
          end
        end
      end
    join
  endtask

  // An abort that would meet the completion is left out, that case has a test of its own
  // AwTaken meets an accepted AW, so the next buffered burst would load in the
  // abort cycle. AwWaiting meets an AW still waiting with every earlier burst's
  // data sent, so the buffer holds nothing but that burst and later ones.
  // WEarly meets an AW still waiting after some of its W beats were taken.
  task automatic abort_after(input int beats, input abort_mode_e mode);
    while ((w_fires < beats) && !job_done) step();
    @(negedge clk);
    while (!job_done && (mode == AbortOnAwTaken) && !(axi_awvalid && axi_awready)) begin
      @(negedge clk);
    end
    while (!job_done && (mode == AbortOnAwWaiting)
           && !(axi_awvalid && !axi_awready && !axi_wvalid && (w_queue.size() == 0))) begin
      @(negedge clk);
    end
    while (!job_done && (mode == AbortOnWEarly)
           && !(axi_awvalid && !axi_awready && (w_early.size() != 0))) begin
      @(negedge clk);
    end
    if (!job_done && !wr_queue_cmpl_valid) begin
      regs_engine_abort = 1'b1;
      abort_seen = 1'b1;
      outstanding_at_abort = slave_outstanding;
      @(negedge clk);
      regs_engine_abort = 1'b0;
    end
  endtask

  function automatic job_end_t make_job_end(input job_cfg_t cfg);
    job_end_t job;
    job = job_end_t'($bits(job_end_t)'(random_wide()));
    job.job_id = JobIdBits'(job_tag * 3 + 7);
    job.status = cfg.status;
    job.result_base = AxiAddrBits'(cfg.base);
    job.hist_dump = cfg.hist_dump;
    job.llr = cfg.llr;
    job.pages_done = PageCountBits'(cfg.pages);
    return job;
  endfunction

  task automatic finish_job(input job_cfg_t cfg, input job_end_t job);
    cmpl_t   seen;
    cmpl_t   want;
    bit      aborted;
    bit      used;
    status_e status;

    // Job end, then the completion and the edge that posts it
    completions.delete();
    send_job(job);
    @(negedge clk);
    while (!wr_queue_cmpl_valid) @(negedge clk);
    if (cfg.abort_at_completion) begin
      regs_engine_abort = 1'b1;
    end
    @(posedge clk);
    #1;
    queue_wr_job_active = 1'b0;
    job_done = 1'b1;
    @(negedge clk);
    regs_engine_abort = 1'b0;
    if (completions.size() != 1) begin
      $fatal(1, "%s: %0d completions", cfg.name, completions.size());
    end
    seen = completions.pop_front();
    if (wr_regs_busy) begin
      $fatal(1, "%s: busy after the completion", cfg.name);
    end

    // Expected completion
    aborted = abort_seen || (cfg.status == StatusAborted);
    used = job.llr && llr_wr_result.valid;
    if (aborted) begin
      status = StatusAborted;
    end else if ((cfg.status == StatusOk) && (error_responses != 0)) begin
      status = StatusAxiWriteError;
    end else begin
      status = cfg.status;
    end
    want = '0;
    want.job_id = job.job_id;
    want.status = status;
    want.set_index = job.set_index;
    want.set_used = job.set_used;
    want.held = job.held;
    want.saturated = job.saturated;
    want.valley = used ? llr_wr_result.valley : '0;
    want.valley_valid = used;
    want.bisect_level = job.bisect_level;
    want.bisect_found = job.bisect_found;
    want.pages_done = job.pages_done;
    if (seen != want) begin
      $fatal(1, "%s: completion %h, expected %h", cfg.name, seen, want);
    end

    // Releases and window buffers
    if (releases_at_completion != ((cfg.status == StatusInvalid && !abort_seen) ? 0 : 1)) begin
      $fatal(1, "%s: %0d histogram releases before the completion", cfg.name,
             releases_at_completion);
    end
    if (window_dones != window_requests) begin
      $fatal(1, "%s: %0d window done pulses for %0d requests", cfg.name, window_dones,
             window_requests);
    end
    if (cfg.error && (error_responses == 0)) begin
      $fatal(1, "%s: no error response was returned", cfg.name);
    end

    // Memory image
    foreach (memory[addr]) begin
      if (forbidden.exists(addr) || !expected.exists(addr)) begin
        $fatal(1, "%s: unexpected write at %h", cfg.name, addr);
      end
      if ((memory[addr] !== expected[addr]) && !(alternative.exists(
              addr
          ) && (error_responses != 0) && (memory[addr] === alternative[addr]))) begin
        $fatal(1, "%s: %h holds %h, expected %h", cfg.name, addr, memory[addr], expected[addr]);
      end
      if (memory_writes[addr] != 1) begin
        $fatal(1, "%s: %h written %0d times", cfg.name, addr, memory_writes[addr]);
      end
    end
    if (!aborted) begin
      foreach (expected[addr]) begin
        if (!memory.exists(addr)) begin
          $fatal(1, "%s: %h never written", cfg.name, addr);
        end
      end
    end
    $display("%s: pages %0d, reads %0d, records %0b, window %0b, dump %0b, llr %0b", cfg.name,
             cfg.pages, cfg.reads, cfg.records, cfg.window, cfg.hist_dump, cfg.llr);
    $display("%s: %0d beats in %0d bursts, %0d before their AW, %0d error responses", cfg.name,
             w_fires, aw_fires, early_beats, error_responses);
    $display("%s: abort %0b, status %0d", cfg.name, abort_seen, seen.status);
    job_tag = job_tag + 1;
  endtask

  task automatic run_job(input job_cfg_t cfg);
    job_end_t job;
    longint unsigned dump_cycles;
    aw_ready_percent = cfg.aw_ready_percent;
    w_ready_percent = cfg.w_ready_percent;
    slave_order = cfg.slave_order;
    b_delay_min = cfg.b_delay_min;
    b_delay_max = cfg.b_delay_max;
    hist_ready_percent = cfg.hist_ready_percent;
    hist_latency_max = cfg.hist_latency_max;
    gap_max = cfg.gap_max;
    if (cfg.abort_idle_before) begin
      pulse_abort();
    end
    job_name = cfg.name;
    job_start_cycle = cycle;
    if (cfg.reset_before) begin
      reset_in_traffic(cfg);
    end
    start_job();
    hist_tag = job_tag;
    llr_wr_result = make_llr(job_tag, cfg.llr_valid);
    error_enabled = cfg.error;
    error_low = cfg.error_low;
    error_high = cfg.error_high;
    fork
      begin
        drive_sources(cfg);
        job = make_job_end(cfg);
        if ((cfg.status == StatusOk) && cfg.hist_dump) begin
          expect_hist(cfg.base, job_tag);
        end
        if ((cfg.status != StatusInvalid) && (cfg.status != StatusAborted)) begin
          expect_job_record(job, llr_wr_result);
        end
        finish_job(cfg, job);
      end
      begin
        if (cfg.abort_after_beats >= 0) begin
          abort_after(cfg.abort_after_beats, cfg.abort_mode);
        end
      end
    join

    if (cfg.check_full_rate) begin
      dump_cycles = dump_last_cycle - first_w_cycle + 1;
      if (dump_cycles > DumpBeats + 4) begin
        $fatal(1, "%s: window dump took %0d cycles for %0d beats", cfg.name, dump_cycles,
               DumpBeats);
      end
      $display("%s: %0d dump beats in %0d cycles", cfg.name, DumpBeats, dump_cycles);
    end
    if (cfg.check_outstanding) begin
      if (outstanding_at_abort == 0) begin
        $fatal(1, "%s: no burst outstanding at the abort", cfg.name);
      end
      $display("%s: %0d bursts outstanding at the abort", cfg.name, outstanding_at_abort);
    end
  endtask

  // Traffic of a job cut by a reset, with the slave and the port models reset too
  task automatic reset_in_traffic(input job_cfg_t cfg);
    job_cfg_t cut;
    cut = cfg;
    cut.pages = 2;
    cut.records = 1'b1;
    cut.window = 1'b1;
    start_job();
    fork
      drive_sources(cut);
      begin
        while (w_fires < 300) step();
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    reset_models();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Port models at rest
  // ---------------------------------------------------------------------------
  task automatic reset_models();
    dlt_wr_record_valid = 1'b0;
    dlt_wr_window_valid = 1'b0;
    sweep_wr_page_valid = 1'b0;
    sweep_wr_job_valid  = 1'b0;
    queue_wr_job_active = 1'b0;
    regs_engine_abort   = 1'b0;
    window_pending.delete();
    buffer_busy[0] = 1'b0;
    buffer_busy[1] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------
  job_cfg_t jobs[$];

  task automatic build_jobs();
    job_cfg_t cfg;

    // Records, window and both job-end writes across 4 KB boundaries
    cfg = default_cfg("boundaries", 64'h0012_3456_5FA8);
    cfg.pages = 2;
    cfg.reads = 5;
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.llr = 1'b1;
    cfg.llr_valid = 1'b1;
    cfg.hist_ready_percent = 60;
    cfg.hist_latency_max = 4;
    jobs.push_back(cfg);

    // Histogram dump and job record, LLR not asked for or not valid
    cfg = default_cfg("llr off", 64'h0000_8000_0040);
    cfg.hist_dump = 1'b1;
    cfg.llr_valid = 1'b1;
    jobs.push_back(cfg);
    cfg = default_cfg("llr invalid", 64'h0000_8001_0FF0);
    cfg.hist_dump = 1'b1;
    cfg.llr = 1'b1;
    jobs.push_back(cfg);

    // Invalid descriptor: completion only
    cfg = default_cfg("invalid", 64'h0000_9000_0000);
    cfg.status = StatusInvalid;
    jobs.push_back(cfg);

    // Error responses keep every write going
    cfg = default_cfg("slverr", 64'h0000_A000_0108);
    cfg.pages = 2;
    cfg.reads = 3;
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.error = 1'b1;
    cfg.error_low = cfg.base + BlockOffset + 'h200;
    cfg.error_high = cfg.base + BlockOffset + 'h2400;
    jobs.push_back(cfg);

    // An earlier status stands over a write error, and the record is written
    cfg = default_cfg("phy timeout", 64'h0000_A100_0000);
    cfg.records = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.status = StatusPhyTimeout;
    cfg.error = 1'b1;
    cfg.error_low = cfg.base;
    cfg.error_high = cfg.base + 'h40;
    jobs.push_back(cfg);

    // Full rate with a responsive slave
    cfg = default_cfg("full rate", 64'h0000_B000_0000);
    cfg.window = 1'b1;
    cfg.aw_ready_percent = 100;
    cfg.w_ready_percent = 100;
    cfg.b_delay_max = 3;
    cfg.gap_max = 0;
    cfg.check_full_rate = 1'b1;
    jobs.push_back(cfg);

    // Abort in mid-dump with bursts outstanding
    cfg = default_cfg("abort mid-dump", 64'h0000_C000_0F00);
    cfg.pages = 3;
    cfg.reads = 4;
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.llr = 1'b1;
    cfg.llr_valid = 1'b1;
    cfg.abort_after_beats = 600;
    cfg.abort_mode = AbortOnAwTaken;
    cfg.aw_ready_percent = 40;
    cfg.b_delay_min = 20;
    cfg.b_delay_max = 60;
    cfg.check_outstanding = 1'b1;
    jobs.push_back(cfg);

    // Abort while an AW waits with its burst alone in the buffer
    cfg = default_cfg("abort with AW waiting", 64'h0000_C080_0000);
    cfg.window = 1'b1;
    cfg.abort_after_beats = 200;
    cfg.abort_mode = AbortOnAwWaiting;
    cfg.aw_ready_percent = 10;
    cfg.w_ready_percent = 100;
    jobs.push_back(cfg);

    // Abort before any write, the job end carries ABORTED
    cfg = default_cfg("abort early", 64'h0000_C100_0000);
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.status = StatusAborted;
    cfg.abort_after_beats = 0;
    jobs.push_back(cfg);

    // Abort during the job-end writes
    cfg = default_cfg("abort at job end", 64'h0000_C200_0000);
    cfg.records = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.abort_after_beats = 40;
    jobs.push_back(cfg);

    // Abort in the cycle of the completion keeps the status
    cfg = default_cfg("abort with completion", 64'h0000_D000_0000);
    cfg.records = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.abort_at_completion = 1'b1;
    jobs.push_back(cfg);

    // Abort with no active job does nothing
    cfg = default_cfg("after idle abort", 64'h0000_D100_0000);
    cfg.records = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.abort_idle_before = 1'b1;
    jobs.push_back(cfg);

    // Random jobs
    for (int unsigned index = 0; index < RandomJobs; index++) begin
      cfg = default_cfg($sformatf("random %0d", index),
                        (random64() & 64'h0000_7FFF_FFFF_FFF8) | 64'h0F00);
      cfg.pages = random_range(1, 3);
      cfg.reads = random_range(1, 6);
      cfg.records = random_percent(70);
      cfg.window = random_percent(40);
      cfg.hist_dump = random_percent(60);
      cfg.llr = random_percent(50);
      cfg.llr_valid = random_percent(80);
      cfg.status = random_percent(75) ? StatusOk : StatusPhyLength;
      cfg.aw_ready_percent = random_range(30, 100);
      cfg.w_ready_percent = random_range(30, 100);
      cfg.b_delay_max = random_range(1, 40);
      cfg.hist_ready_percent = random_range(30, 100);
      cfg.hist_latency_max = random_range(1, 6);
      if (random_percent(25)) begin
        cfg.error = 1'b1;
        cfg.error_low = cfg.base;
        cfg.error_high = cfg.base + 'h3000;
      end
      if (random_percent(30)) begin
        cfg.abort_after_beats = random_range(0, 150);
      end
      jobs.push_back(cfg);
    end

    // Reset in mid-traffic, then a record in the first cycle out of reset
    cfg = default_cfg("after reset", 64'h0000_E100_0000);
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.gap_max = 0;
    cfg.reset_before = 1'b1;
    jobs.push_back(cfg);

    // A slow W channel fills the histogram buffer during the dump
    cfg = default_cfg("hist buffer full", 64'h0000_E200_0000);
    cfg.hist_dump = 1'b1;
    cfg.aw_ready_percent = 100;
    cfg.w_ready_percent = 5;
    cfg.hist_ready_percent = 100;
    cfg.hist_latency_max = 1;
    jobs.push_back(cfg);

    // Slaves that order AW against W, each a legal AXI4 slave
    cfg = default_cfg("aw after wvalid", 64'h0000_F000_0FC0);
    cfg.pages = 2;
    cfg.reads = 4;
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.llr = 1'b1;
    cfg.llr_valid = 1'b1;
    cfg.slave_order = SlaveAwAfterW;
    jobs.push_back(cfg);
    cfg = default_cfg("aw after wlast", 64'h0000_F100_0F80);
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.slave_order = SlaveAwAfterWlast;
    cfg.aw_ready_percent = 100;
    jobs.push_back(cfg);
    cfg = default_cfg("w after awvalid", 64'h0000_F200_0FC0);
    cfg.pages = 2;
    cfg.records = 1'b1;
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.slave_order = SlaveWAfterAw;
    jobs.push_back(cfg);

    // Abort while an AW waits for the beats it has seen, which must still complete
    cfg = default_cfg("abort with W ahead of AW", 64'h0000_F300_0000);
    cfg.window = 1'b1;
    cfg.hist_dump = 1'b1;
    cfg.abort_after_beats = 100;
    cfg.abort_mode = AbortOnWEarly;
    cfg.slave_order = SlaveAwAfterW;
    cfg.aw_ready_percent = 20;
    jobs.push_back(cfg);
  endtask

  initial begin : test
    dlt_wr_record        = '0;
    dlt_wr_window_buffer = 1'b0;
    dlt_wr_window_addr   = '0;
    sweep_wr_page        = '0;
    sweep_wr_job         = '0;
    llr_wr_result        = '0;
    reset_models();
    build_jobs();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();

    foreach (jobs[index]) begin
      run_job(jobs[index]);
    end

    $display("%0d cycles", cycle);
    $display("PASS writer");
    $finish;
  end

endmodule
