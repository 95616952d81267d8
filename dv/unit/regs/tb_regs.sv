// =============================================================================
// tb_regs.sv
// Unit testbench of the registers and job queue
// =============================================================================

module tb_regs;
  import ryg_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants from the register map
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxWaits = 100;
  localparam int unsigned RandomOps = 500;

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrCmd = 16'h0008;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrIrqStatus = 16'h0010;
  localparam logic [15:0] AddrIrqMask = 16'h0014;
  localparam logic [15:0] AddrWatchdog = 16'h0018;
  localparam logic [15:0] AddrCompLo = 16'h0020;
  localparam logic [15:0] AddrCompHi = 16'h0024;
  localparam logic [15:0] AddrCntPages = 16'h0030;
  localparam logic [15:0] AddrCntReads = 16'h0034;
  localparam logic [15:0] AddrCntStray = 16'h0038;
  localparam logic [15:0] AddrCntDoutHold = 16'h003C;
  localparam logic [15:0] AddrCntStall = 16'h0040;
  localparam logic [15:0] AddrLlrValley = 16'h0050;
  localparam logic [15:0] AddrLlrSoft0 = 16'h0054;
  localparam logic [15:0] AddrLlrSoft1 = 16'h0058;
  localparam logic [15:0] AddrLlrFlags = 16'h005C;
  localparam logic [15:0] AddrLlr0 = 16'h0060;
  localparam logic [15:0] AddrAbove = 16'h0080;
  localparam logic [15:0] AddrDesc0 = 16'h0100;
  localparam logic [15:0] AddrLevel = 16'h0400;
  localparam logic [15:0] AddrMode = 16'h0500;
  localparam logic [15:0] AddrTemplate = 16'h0800;
  localparam logic [15:0] AddrHist = 16'h1000;

  localparam logic [31:0] IdValue = 32'h5259_4752;
  localparam logic [31:0] VersionValue = 32'h0001_0001;

  localparam int unsigned CmdPush = 0;
  localparam int unsigned CmdAbort = 1;
  localparam int unsigned CmdPop = 2;
  localparam int unsigned CmdResume = 3;
  localparam int unsigned CmdClearCounters = 4;
  localparam int unsigned CmdReleaseSet0 = 5;
  localparam int unsigned CmdReleaseSet1 = 6;
  localparam int unsigned CmdDiscardRestore = 7;

  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqOverflow = 1;
  localparam int unsigned IrqHalted = 2;
  localparam int unsigned IrqSaturation = 3;
  localparam int unsigned IrqStray = 4;
  localparam logic [31:0] IrqAll = 32'h0000_001F;

  localparam int unsigned StatusEngineBusy = 0;
  localparam int unsigned StatusAxiBusy = 1;
  localparam int unsigned StatusHalted = 2;
  localparam int unsigned StatusQueueFull = 3;
  localparam int unsigned StatusCompValid = 4;
  localparam int unsigned StatusJobActive = 5;
  localparam int unsigned StatusRestorePending = 6;

  localparam int unsigned DescWords = 12;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CmplDepth = 16;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle watchdog
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #(HalfPeriod) clk = ~clk;

  // Counted on the falling edge so that rising-edge monitors read a settled value
  always @(negedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "cycle watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Wiring, named as in the top level
  // ---------------------------------------------------------------------------
  logic                              apb_psel = 1'b0;
  logic                              apb_penable = 1'b0;
  logic                              apb_pwrite = 1'b0;
  logic            [ApbAddrBits-1:0] apb_paddr = '0;
  logic            [ApbDataBits-1:0] apb_pwdata = '0;
  logic            [            3:0] apb_pstrb = '0;
  logic            [            2:0] apb_pprot = '0;
  logic            [ApbDataBits-1:0] apb_prdata;
  logic                              apb_pready;
  logic                              apb_pslverr;
  logic                              irq;

  logic                              regs_queue_push;
  desc_t                             regs_queue_desc;
  logic                              regs_queue_pop;
  logic                              regs_queue_resume;
  logic                              regs_engine_abort;
  logic                              queue_regs_full;
  logic                              queue_regs_cmpl_valid;
  cmpl_t                             queue_regs_cmpl;
  logic            [            3:0] queue_regs_desc_count;
  logic            [            4:0] queue_regs_cmpl_count;
  logic                              queue_regs_halted;
  logic                              queue_regs_cmpl_posted;
  logic                              queue_regs_job_active;
  logic                              queue_wr_job_active;

  logic                              regs_seq_table_write_valid;
  table_write_t                      regs_seq_table_write;
  logic                              regs_seq_table_read_valid;
  table_write_t                      regs_seq_table_read;
  logic                              seq_regs_table_read_data_valid = 1'b0;
  logic            [           31:0] seq_regs_table_read_data = '0;
  logic            [           31:0] regs_seq_watchdog;

  logic                              regs_hist_read_valid;
  hist_host_addr_t                   regs_hist_read_addr;
  logic                              hist_regs_read_ready = 1'b0;
  logic                              hist_regs_read_data_valid = 1'b0;
  logic            [    BinBits-1:0] hist_regs_read_data = '0;
  logic            [   SetCount-1:0] regs_hist_release;
  set_state_e      [   SetCount-1:0] hist_regs_set_state = {SetFree, SetFree};
  logic                              hist_regs_saturated = 1'b0;
  llr_result_t                       llr_regs_result = '0;

  logic                              sweep_regs_busy = 1'b0;
  logic                              seq_regs_busy = 1'b0;
  logic                              dlt_regs_busy = 1'b0;
  logic                              hist_regs_busy = 1'b0;
  logic                              llr_regs_busy = 1'b0;
  logic                              wr_regs_busy = 1'b0;
  logic                              fetch_regs_busy = 1'b0;
  logic                              sweep_regs_page_done = 1'b0;
  logic                              dlt_regs_read_done = 1'b0;
  logic                              dlt_regs_stray_beat = 1'b0;
  logic                              dlt_regs_stall = 1'b0;
  logic                              seq_regs_dout_hold = 1'b0;
  logic                              seq_regs_restore_pending = 1'b0;
  logic                              regs_seq_restore_discard;
  int unsigned                       count_discard = 0;

  logic                              queue_sweep_job_valid;
  desc_t                             queue_sweep_job;
  logic                              sweep_queue_job_ready = 1'b0;
  logic                              sweep_queue_halt = 1'b0;
  logic                              wr_queue_cmpl_valid = 1'b0;
  cmpl_t                             wr_queue_cmpl = '0;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  ryg_apb_regs u_regs (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (apb_pprot),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (apb_pready),
      .apb_pslverr                   (apb_pslverr),
      .irq                           (irq),
      .regs_queue_push               (regs_queue_push),
      .regs_queue_desc               (regs_queue_desc),
      .regs_queue_pop                (regs_queue_pop),
      .regs_queue_resume             (regs_queue_resume),
      .regs_engine_abort             (regs_engine_abort),
      .queue_regs_full               (queue_regs_full),
      .queue_regs_cmpl_valid         (queue_regs_cmpl_valid),
      .queue_regs_cmpl               (queue_regs_cmpl),
      .queue_regs_desc_count         (queue_regs_desc_count),
      .queue_regs_cmpl_count         (queue_regs_cmpl_count),
      .queue_regs_halted             (queue_regs_halted),
      .queue_regs_cmpl_posted        (queue_regs_cmpl_posted),
      .queue_regs_job_active         (queue_regs_job_active),
      .regs_seq_table_write_valid    (regs_seq_table_write_valid),
      .regs_seq_table_write          (regs_seq_table_write),
      .regs_seq_table_read_valid     (regs_seq_table_read_valid),
      .regs_seq_table_read           (regs_seq_table_read),
      .seq_regs_table_read_data_valid(seq_regs_table_read_data_valid),
      .seq_regs_table_read_data      (seq_regs_table_read_data),
      .regs_seq_watchdog             (regs_seq_watchdog),
      .regs_hist_read_valid          (regs_hist_read_valid),
      .regs_hist_read_addr           (regs_hist_read_addr),
      .hist_regs_read_ready          (hist_regs_read_ready),
      .hist_regs_read_data_valid     (hist_regs_read_data_valid),
      .hist_regs_read_data           (hist_regs_read_data),
      .regs_hist_release             (regs_hist_release),
      .hist_regs_set_state           (hist_regs_set_state),
      .hist_regs_saturated           (hist_regs_saturated),
      .llr_regs_result               (llr_regs_result),
      .sweep_regs_busy               (sweep_regs_busy),
      .seq_regs_busy                 (seq_regs_busy),
      .dlt_regs_busy                 (dlt_regs_busy),
      .hist_regs_busy                (hist_regs_busy),
      .llr_regs_busy                 (llr_regs_busy),
      .wr_regs_busy                  (wr_regs_busy),
      .fetch_regs_busy               (fetch_regs_busy),
      .sweep_regs_page_done          (sweep_regs_page_done),
      .dlt_regs_read_done            (dlt_regs_read_done),
      .dlt_regs_stray_beat           (dlt_regs_stray_beat),
      .dlt_regs_stall                (dlt_regs_stall),
      .seq_regs_dout_hold            (seq_regs_dout_hold),
      .seq_regs_restore_pending      (seq_regs_restore_pending),
      .regs_seq_restore_discard      (regs_seq_restore_discard)
  );

  ryg_job_queue u_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_queue_push       (regs_queue_push),
      .regs_queue_desc       (regs_queue_desc),
      .regs_queue_pop        (regs_queue_pop),
      .regs_queue_resume     (regs_queue_resume),
      .regs_engine_abort     (regs_engine_abort),
      .queue_regs_full       (queue_regs_full),
      .queue_regs_cmpl_valid (queue_regs_cmpl_valid),
      .queue_regs_cmpl       (queue_regs_cmpl),
      .queue_regs_desc_count (queue_regs_desc_count),
      .queue_sweep_job_live  (),
      .queue_regs_cmpl_count (queue_regs_cmpl_count),
      .queue_regs_halted     (queue_regs_halted),
      .queue_regs_cmpl_posted(queue_regs_cmpl_posted),
      .queue_regs_job_active (queue_regs_job_active),
      .queue_wr_job_active   (queue_wr_job_active),
      .queue_sweep_job_valid (queue_sweep_job_valid),
      .queue_sweep_job       (queue_sweep_job),
      .sweep_queue_job_ready (sweep_queue_job_ready),
      .sweep_queue_halt      (sweep_queue_halt),
      .wr_queue_cmpl_valid   (wr_queue_cmpl_valid),
      .wr_queue_cmpl         (wr_queue_cmpl)
  );

  // ---------------------------------------------------------------------------
  // Reference layouts
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] field_mask(input int unsigned msb, input int unsigned lsb);
    logic [31:0] mask = '0;
    for (int unsigned i = lsb; i <= msb; i++) begin
      mask[i] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [31:0] desc_mask(input int unsigned word);
    case (word)
      4: return field_mask(27, 0);
      5: return field_mask(19, 0);
      6: return field_mask(17, 0);
      8, 10: return field_mask(15, 0);
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic logic [31:0] level_mask(input bit word);
    if (word) begin
      return field_mask(23, 0);
    end
    return field_mask(
        6, 0
    ) | field_mask(
        14, 8
    ) | field_mask(
        17, 16
    ) | field_mask(
        23, 20
    ) | field_mask(
        26, 24
    ) | field_mask(
        31, 31
    );
  endfunction

  function automatic desc_t expected_desc(input logic [DescWords-1:0][31:0] word);
    desc_t d;
    d                      = '0;
    d.job_id               = word[0][15:0];
    d.target               = word[0][17:16];
    d.mode                 = cell_mode_e'(word[0][19:18]);
    d.level_index          = word[0][23:20];
    d.order                = order_e'(word[0][25:24]);
    d.capture.window       = word[0][26];
    d.capture.read_records = word[0][27];
    d.capture.hist_dump    = word[0][28];
    d.capture.classify     = word[0][29];
    d.capture.llr          = word[0][30];
    d.capture.hold         = word[0][31];
    d.row                  = word[1][23:0];
    d.start_offset         = word[1][31:24];
    d.column               = word[2][15:0];
    d.page_count           = word[2][31:16];
    d.row_stride           = word[3][23:0];
    d.step                 = word[3][31:24];
    d.page_beats           = word[4][11:0];
    d.level_count          = word[4][20:12];
    d.repeat_count         = word[4][25:21];
    d.valley_width         = word[4][27:26];
    d.window_start         = word[5][11:0];
    d.soft_step            = word[5][19:12];
    d.bisect_target        = word[6][17:0];
    d.result_base          = {word[8][15:0], word[7]};
    d.ref_base             = {word[10][15:0], word[9]};
    d.ref_stride           = word[11];
    return d;
  endfunction

  function automatic logic [31:0] comp_lo(input cmpl_t c);
    logic [31:0] w = '0;
    w[15:0]  = c.job_id;
    w[19:16] = c.status;
    w[20]    = c.set_index;
    w[21]    = c.set_used;
    w[22]    = c.held;
    w[23]    = c.saturated;
    w[31:24] = c.valley;
    return w;
  endfunction

  function automatic logic [31:0] comp_hi(input cmpl_t c);
    logic [31:0] w = '0;
    w[7:0]   = c.bisect_level;
    w[8]     = c.bisect_found;
    w[9]     = c.valley_valid;
    w[31:16] = c.pages_done;
    return w;
  endfunction

  function automatic cmpl_t random_cmpl(input logic [15:0] job_id, input status_e status);
    cmpl_t c;
    c          = cmpl_t'({$urandom, $urandom});
    c.reserved = '0;
    c.job_id   = job_id;
    c.status   = status;
    return c;
  endfunction

  function automatic cmpl_t flushed_cmpl(input logic [15:0] job_id);
    cmpl_t c;
    c        = '0;
    c.job_id = job_id;
    c.status = StatusFlushed;
    return c;
  endfunction

  function automatic logic [31:0] hist_value(input logic set, input logic context_b,
                                             input logic [8:0] bin);
    return {4'hA, 2'b00, set, context_b, 7'd0, bin, ~bin[7:0]};
  endfunction

  // Reads of these regions take wait states
  function automatic bit slow_address(input logic [15:0] addr);
    return (addr >= AddrHist && addr < 16'h2000) || (addr >= AddrAbove && addr < 16'h0090)
        || (addr >= AddrLevel && addr < 16'h0400 + 8 * LevelEntries)
        || (addr >= AddrMode && addr < 16'h0510)
        || (addr >= AddrTemplate && addr < 16'h0A00);
  endfunction

  // ---------------------------------------------------------------------------
  // Pulse monitors
  // ---------------------------------------------------------------------------
  int unsigned count_push = 0;
  int unsigned count_pop = 0;
  int unsigned count_resume = 0;
  int unsigned count_abort = 0;
  int unsigned count_release[SetCount] = '{0, 0};
  int unsigned count_table_write = 0;
  int unsigned count_table_read = 0;
  int unsigned count_hist_read = 0;
  int unsigned count_posted = 0;
  longint posted_cycle[$];
  bit pop_met_post = 1'b0;
  bit abort_met_post = 1'b0;
  longint abort_cycle = 0;
  longint resume_cycle = 0;
  longint halt_cycle = 0;
  table_write_t table_write_log[$];
  table_write_t table_read_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (regs_queue_push) count_push++;
      if (regs_queue_pop) count_pop++;
      if (regs_queue_resume) begin
        count_resume++;
        resume_cycle = cycle;
      end
      if (sweep_queue_halt) halt_cycle = cycle;
      if (regs_engine_abort) begin
        count_abort++;
        abort_cycle = cycle;
      end
      if (regs_hist_release[0]) count_release[0]++;
      if (regs_hist_release[1]) count_release[1]++;
      if (regs_queue_pop && wr_queue_cmpl_valid) pop_met_post = 1'b1;
      if (regs_engine_abort && wr_queue_cmpl_valid) abort_met_post = 1'b1;
      if (queue_regs_cmpl_posted) begin
        count_posted++;
        posted_cycle.push_back(cycle);
      end
      if (regs_seq_table_write_valid) begin
        count_table_write++;
        table_write_log.push_back(regs_seq_table_write);
      end
      if (regs_seq_table_read_valid) begin
        count_table_read++;
        table_read_log.push_back(regs_seq_table_read);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep controller stub
  // ---------------------------------------------------------------------------
  desc_t taken[$];
  longint taken_cycle[$];

  always @(posedge clk) begin
    if (rst_n && queue_sweep_job_valid && sweep_queue_job_ready) begin
      taken.push_back(queue_sweep_job);
      taken_cycle.push_back(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer stub, table storage answering one cycle after a read
  // ---------------------------------------------------------------------------
  logic [31:0] level_store           [ LevelEntries] [2];
  logic [31:0] mode_store            [    ModeCount];
  logic [31:0] template_store        [TemplateDepth];
  logic        seq_answer_due = 1'b0;
  logic [31:0] seq_answer_data = '0;

  function automatic logic [31:0] table_mask(input table_write_t request);
    case (request.table_sel)
      TableLevel: return level_mask(request.word);
      TableMode: return field_mask(6, 0) | field_mask(14, 8);
      default: return field_mask(15, 0);
    endcase
  endfunction

  // Reserved bits of an answer carry noise, which the registers must hide
  function automatic logic [31:0] table_lookup(input table_write_t request);
    logic [31:0] noise = $urandom & ~table_mask(request);
    case (request.table_sel)
      TableLevel: return level_store[request.index][request.word] | noise;
      TableMode: return mode_store[request.index] | noise;
      default: return template_store[request.index] | noise;
    endcase
  endfunction

  always @(posedge clk) begin
    seq_answer_due <= rst_n && regs_seq_table_read_valid;
    if (regs_seq_table_read_valid) begin
      seq_answer_data <= table_lookup(regs_seq_table_read);
    end
    if (rst_n && regs_seq_table_write_valid) begin
      case (regs_seq_table_write.table_sel)
        TableLevel:
        level_store[regs_seq_table_write.index][regs_seq_table_write.word] <=
            regs_seq_table_write.data;
        TableMode: mode_store[regs_seq_table_write.index] <= regs_seq_table_write.data;
        default: template_store[regs_seq_table_write.index] <= regs_seq_table_write.data;
      endcase
    end
  end

  always @(negedge clk) begin
    seq_regs_table_read_data_valid = seq_answer_due;
    seq_regs_table_read_data = seq_answer_due ? seq_answer_data : $urandom;
  end

  // ---------------------------------------------------------------------------
  // Histogram stub, random ready and data latency
  // ---------------------------------------------------------------------------
  bit              hist_busy = 1'b0;
  int unsigned     hist_latency = 0;
  hist_host_addr_t hist_addr_seen = '0;
  hist_host_addr_t hist_addr_log       [$];

  always @(posedge clk) begin
    if (rst_n && regs_hist_read_valid && hist_regs_read_ready) begin
      hist_busy = 1'b1;
      hist_latency = $urandom_range(1, 12);
      hist_addr_seen = regs_hist_read_addr;
      hist_addr_log.push_back(regs_hist_read_addr);
      count_hist_read++;
    end
  end

  always @(negedge clk) begin
    hist_regs_read_data_valid = 1'b0;
    hist_regs_read_data = $urandom;
    if (hist_busy) begin
      hist_latency--;
      if (hist_latency == 0) begin
        hist_busy = 1'b0;
        hist_regs_read_data_valid = 1'b1;
        hist_regs_read_data =
            hist_value(hist_addr_seen.set_index, hist_addr_seen.context_b, hist_addr_seen.bin);
      end
    end
    hist_regs_read_ready = regs_hist_read_valid && !hist_busy && ($urandom_range(0, 2) == 0);
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                            output int unsigned waits);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = write ? strb : 4'h0;
    apb_pprot   = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    waits = 0;
    @(posedge clk);
    while (!apb_pready) begin
      waits++;
      if (waits > MaxWaits) begin
        $fatal(1, "APB transfer to %h never completed", addr);
      end
      @(posedge clk);
    end
    rdata = apb_prdata;
    error = apb_pslverr;
    #1;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    int unsigned waits;
    apb_access(1'b1, addr, data, 4'hF, rdata, error, waits);
    if (error || waits != 0) begin
      $fatal(1, "write %h to %h: error %0d, %0d wait states", data, addr, error, waits);
    end
  endtask

  task automatic reg_write_refused(input logic [15:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    int unsigned waits;
    apb_access(1'b1, addr, data, strb, rdata, error, waits);
    if (!error || waits != 0) begin
      $fatal(1, "write %h to %h strobes %h: error %0d, %0d wait states", data, addr, strb, error,
             waits);
    end
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    int unsigned waits;
    apb_access(1'b0, addr, 32'($urandom), 4'h0, data, error, waits);
    if (error) begin
      $fatal(1, "read of %h got PSLVERR", addr);
    end
    if (slow_address(addr) ? (waits == 0) : (waits != 0)) begin
      $fatal(1, "read of %h took %0d wait states", addr, waits);
    end
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) begin
      $fatal(1, "read of %h returned %h, expected %h", addr, data, expected);
    end
  endtask

  task automatic reg_read_refused(input logic [15:0] addr);
    logic [31:0] data;
    bit error;
    int unsigned waits;
    apb_access(1'b0, addr, '0, 4'h0, data, error, waits);
    if (!error || waits != 0) begin
      $fatal(1, "read of %h: error %0d, %0d wait states", addr, error, waits);
    end
  endtask

  task automatic command(input int unsigned bit_index);
    reg_write(AddrCmd, 32'(1) << bit_index);
  endtask

  // ---------------------------------------------------------------------------
  // Stub controls
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Let the sweep controller take one job, or report that none was offered
  task automatic sweep_take(output bit took, output desc_t job);
    int unsigned previous = taken.size();
    took = 1'b0;
    job  = '0;
    @(negedge clk);
    sweep_queue_job_ready = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (taken.size() > previous) begin
        took = 1'b1;
        job  = taken[previous];
        break;
      end
    end
    sweep_queue_job_ready = 1'b0;
  endtask

  task automatic take_expect(input logic [15:0] job_id);
    bit    took;
    desc_t job;
    sweep_take(took, job);
    if (!took) begin
      $fatal(1, "job %h was not offered", job_id);
    end
    if (job.job_id !== job_id) begin
      $fatal(1, "sweep took job %h, expected %h", job.job_id, job_id);
    end
  endtask

  task automatic take_none();
    bit    took;
    desc_t job;
    sweep_take(took, job);
    if (took) begin
      $fatal(1, "sweep took job %h, none expected", job.job_id);
    end
  endtask

  task automatic writer_post(input cmpl_t entry);
    @(negedge clk);
    wr_queue_cmpl_valid = 1'b1;
    wr_queue_cmpl = entry;
    @(negedge clk);
    wr_queue_cmpl_valid = 1'b0;
    wr_queue_cmpl = cmpl_t'({$urandom, $urandom});
  endtask

  task automatic pulse(ref logic signal_ref);
    @(negedge clk);
    signal_ref = 1'b1;
    @(negedge clk);
    signal_ref = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Queue helpers
  // ---------------------------------------------------------------------------
  task automatic push_job(input logic [15:0] job_id);
    reg_write(AddrDesc0, {16'h0000, job_id});
    command(CmdPush);
  endtask

  task automatic push_refused(input logic [15:0] job_id);
    int unsigned previous = count_push;
    reg_write(AddrDesc0, {16'h0000, job_id});
    reg_write_refused(AddrCmd, 32'(1) << CmdPush);
    wait_cycles(2);
    if (count_push != previous) begin
      $fatal(1, "refused push reached the queue");
    end
  endtask

  task automatic expect_head(input cmpl_t entry);
    reg_expect(AddrCompLo, comp_lo(entry));
    reg_expect(AddrCompHi, comp_hi(entry));
  endtask

  task automatic pop_expect(input cmpl_t entry);
    expect_head(entry);
    command(CmdPop);
  endtask

  task automatic status_read(output logic [31:0] status);
    reg_read(AddrStatus, status);
  endtask

  task automatic expect_counts(input int unsigned desc_count, input int unsigned comp_count,
                               input bit job_active, input bit full);
    logic [31:0] status;
    status_read(status);
    if (status[11:8] != 4'(desc_count) || status[20:16] != 5'(comp_count)
        || status[StatusJobActive] != job_active || status[StatusQueueFull] != full
        || status[StatusCompValid] != (comp_count != 0)) begin
      $fatal(1, "STATUS %h, expected %0d queued, %0d completions, active %0d, full %0d", status,
             desc_count, comp_count, job_active, full);
    end
  endtask

  // Run one job from push to posted completion, the entry stays held
  task automatic run_job(input logic [15:0] job_id, output cmpl_t entry);
    push_job(job_id);
    take_expect(job_id);
    entry = random_cmpl(job_id, StatusOk);
    writer_post(entry);
  endtask

  task automatic drain_completions();
    logic [31:0] status;
    status_read(status);
    repeat (status[20:16]) command(CmdPop);
    expect_counts(0, 0, 1'b0, 1'b0);
  endtask

  task automatic irq_clear_all();
    reg_write(AddrIrqStatus, IrqAll);
    reg_expect(AddrIrqStatus, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    reg_expect(AddrId, IdValue);
    reg_expect(AddrVersion, VersionValue);
    reg_expect(AddrCmd, 32'h0);
    reg_expect(AddrStatus, 32'h0);
    reg_expect(AddrIrqStatus, 32'h0);
    reg_expect(AddrIrqMask, 32'h0);
    reg_expect(AddrWatchdog, 32'h0);
    reg_expect(AddrCompLo, 32'h0);
    reg_expect(AddrCompHi, 32'h0);
    for (int unsigned i = 0; i < 5; i++) begin
      reg_expect(AddrCntPages + 16'(4 * i), 32'h0);
    end
    for (int unsigned i = 0; i < DescWords; i++) begin
      reg_expect(AddrDesc0 + 16'(4 * i), 32'h0);
    end
    if (irq !== 1'b0 || regs_seq_watchdog !== '0 || queue_sweep_job_valid !== 1'b0) begin
      $fatal(1, "outputs not at reset values");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read-write and read-only registers
  // ---------------------------------------------------------------------------
  task automatic test_read_write();
    logic [15:0] read_only[] = '{
        AddrId,
        AddrVersion,
        AddrStatus,
        AddrCompLo,
        AddrCompHi,
        AddrCntPages,
        AddrCntReads,
        AddrCntStray,
        AddrCntDoutHold,
        AddrCntStall,
        AddrLlrValley,
        AddrLlrSoft0,
        AddrLlrSoft1,
        AddrLlrFlags,
        AddrLlr0,
        16'h007C,
        AddrAbove,
        16'h008C,
        AddrHist,
        16'h1FFC
    };
    logic [31:0] value;
    int unsigned hist_before;

    // Descriptor staging
    for (int unsigned i = 0; i < DescWords; i++) begin
      reg_write(AddrDesc0 + 16'(4 * i), 32'hFFFF_FFFF);
      reg_expect(AddrDesc0 + 16'(4 * i), desc_mask(i));
      value = $urandom;
      reg_write(AddrDesc0 + 16'(4 * i), value);
      reg_expect(AddrDesc0 + 16'(4 * i), value & desc_mask(i));
      reg_write(AddrDesc0 + 16'(4 * i), 32'h0);
    end

    // Interrupt mask and watchdog
    reg_write(AddrIrqMask, 32'hFFFF_FFFF);
    reg_expect(AddrIrqMask, IrqAll);
    reg_write(AddrIrqMask, 32'h0);
    value = $urandom;
    reg_write(AddrWatchdog, value);
    reg_expect(AddrWatchdog, value);
    if (regs_seq_watchdog !== value) begin
      $fatal(1, "watchdog output %h, expected %h", regs_seq_watchdog, value);
    end
    reg_write(AddrWatchdog, 32'h0);

    // Read-only registers refuse writes and keep their value
    hist_before = count_hist_read;
    foreach (read_only[i]) begin
      reg_write_refused(read_only[i], 32'hFFFF_FFFF);
    end
    reg_expect(AddrId, IdValue);
    reg_expect(AddrVersion, VersionValue);
    reg_expect(AddrStatus, 32'h0);
    reg_expect(AddrCompLo, 32'h0);
    reg_expect(AddrCntPages, 32'h0);
    reg_expect(AddrLlr0, 32'h0);
    if (count_hist_read != hist_before) begin
      $fatal(1, "refused write reached the histogram RAM");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Unmapped, unaligned and partial-strobe accesses
  // ---------------------------------------------------------------------------
  task automatic test_slverr();
    logic [15:0] unmapped[] = '{
        16'h001C,
        16'h0028,
        16'h002C,
        16'h0044,
        16'h0048,
        16'h004C,
        16'h0090,
        16'h00FC,
        16'h0130,
        16'h013C,
        16'h0200,
        16'h03FC,
        16'h04D0,
        16'h04D4,
        16'h04FC,
        16'h0510,
        16'h07FC,
        16'h0A00,
        16'h0FFC,
        16'h2000,
        16'h8000,
        16'hFFFC
    };
    logic [15:0] unaligned[] = '{
        16'h0001,
        16'h0002,
        16'h0003,
        16'h0105,
        16'h0402,
        16'h0811,
        16'h1001,
        16'h0082
    };
    logic [3:0] partial[] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'hB};
    int unsigned table_writes = count_table_write;
    int unsigned table_reads = count_table_read;
    int unsigned hist_reads = count_hist_read;
    int unsigned pushes = count_push;

    foreach (unmapped[i]) begin
      reg_read_refused(unmapped[i]);
      reg_write_refused(unmapped[i], 32'hFFFF_FFFF);
    end
    foreach (unaligned[i]) begin
      reg_read_refused(unaligned[i]);
      reg_write_refused(unaligned[i], 32'h0000_0001);
    end
    reg_expect(AddrDesc0, 32'h0);
    reg_expect(AddrDesc0 + 16'h4, 32'h0);

    // Partial strobes
    foreach (partial[i]) begin
      reg_write_refused(AddrDesc0, 32'h1234_5678, partial[i]);
      reg_write_refused(AddrIrqMask, IrqAll, partial[i]);
      reg_write_refused(AddrTemplate, 32'h0000_1234, partial[i]);
      reg_write_refused(AddrCmd, 32'(1) << CmdPush, partial[i]);
    end
    reg_expect(AddrDesc0, 32'h0);
    reg_expect(AddrIrqMask, 32'h0);
    wait_cycles(2);
    if (count_table_write != table_writes || count_table_read != table_reads
        || count_hist_read != hist_reads || count_push != pushes) begin
      $fatal(1, "a refused access had an effect");
    end
  endtask

  // ---------------------------------------------------------------------------
  // CMD decode
  // ---------------------------------------------------------------------------
  task automatic test_cmd_decode();
    logic [31:0] multi[] = '{
        32'h0000_0003,
        32'h0000_0081,
        32'h0000_0060,
        32'h8000_0001,
        32'hFFFF_FFFF,
        32'h0000_0014
    };
    int unsigned commands_before;

    commands_before = count_push + count_pop + count_resume + count_abort + count_release[0]
        + count_release[1];
    reg_expect(AddrCmd, 32'h0);
    reg_write(AddrCmd, 32'h0);
    reg_write(AddrCmd, 32'h0000_0100);
    reg_write(AddrCmd, 32'h8000_0000);
    foreach (multi[i]) begin
      reg_write_refused(AddrCmd, multi[i]);
    end
    wait_cycles(2);
    if (count_push + count_pop + count_resume + count_abort + count_release[0]
        + count_release[1] != commands_before) begin
      $fatal(1, "a CMD write without a single command bit had an effect");
    end
    expect_counts(0, 0, 1'b0, 1'b0);

    // Single-bit commands pulse their own output once
    command(CmdReleaseSet0);
    command(CmdReleaseSet1);
    command(CmdResume);
    command(CmdAbort);
    command(CmdPop);
    wait_cycles(2);
    if (count_release[0] != 1 || count_release[1] != 1 || count_resume != 1 || count_abort != 1
        || count_pop != 1) begin
      $fatal(1, "command pulses: release %0d %0d, resume %0d, abort %0d, pop %0d",
             count_release[0], count_release[1], count_resume, count_abort, count_pop);
    end
    expect_counts(0, 0, 1'b0, 1'b0);
    reg_expect(AddrIrqStatus, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor decode and completion fields
  // ---------------------------------------------------------------------------
  task automatic test_descriptor();
    logic [DescWords-1:0][31:0] word;
    bit    took;
    desc_t job;
    desc_t expected;
    cmpl_t entry;

    for (int round = 0; round < 4; round++) begin
      for (int unsigned i = 0; i < DescWords; i++) begin
        word[i] = (round == 0) ? 32'hFFFF_FFFF : 32'($urandom);
        reg_write(AddrDesc0 + 16'(4 * i), word[i]);
        word[i] &= desc_mask(i);
      end
      expected = expected_desc(word);
      command(CmdPush);
      expect_counts(1, 0, 1'b0, 1'b0);
      sweep_take(took, job);
      if (!took || job !== expected) begin
        $fatal(1, "descriptor taken %h, expected %h", job, expected);
      end
      for (int unsigned i = 0; i < DescWords; i++) begin
        reg_expect(AddrDesc0 + 16'(4 * i), word[i]);
      end
      expect_counts(0, 0, 1'b1, 1'b0);

      entry = random_cmpl(word[0][15:0], status_e'($urandom_range(0, 7)));
      if (round == 0) begin
        entry = cmpl_t'(64'hFFFF_FFFF_FFFF_FFFF);
        entry.reserved = '0;
      end
      writer_post(entry);
      expect_counts(0, 1, 1'b0, 1'b0);
      pop_expect(entry);
      expect_counts(0, 0, 1'b0, 1'b0);
      reg_expect(AddrCompLo, 32'h0);
      reg_expect(AddrCompHi, 32'h0);
    end
    for (int unsigned i = 0; i < DescWords; i++) begin
      reg_write(AddrDesc0 + 16'(4 * i), 32'h0);
    end
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Eight queued descriptors
  // ---------------------------------------------------------------------------
  task automatic test_queue_full();
    cmpl_t entry[QueueDepth];
    logic [31:0] value;

    for (int unsigned i = 0; i < QueueDepth; i++) begin
      expect_counts(i, 0, 1'b0, 1'b0);
      push_job(16'h0100 + 16'(i));
    end
    expect_counts(QueueDepth, 0, 1'b0, 1'b1);
    reg_expect(AddrIrqStatus, 32'h0);
    push_refused(16'h01FF);
    reg_expect(AddrIrqStatus, 32'(1) << IrqOverflow);
    expect_counts(QueueDepth, 0, 1'b0, 1'b1);
    irq_clear_all();

    // Jobs leave in order, one at a time
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      take_expect(16'h0100 + 16'(i));
      take_none();
      entry[i] = random_cmpl(16'h0100 + 16'(i), StatusOk);
      writer_post(entry[i]);
    end
    expect_counts(0, QueueDepth, 1'b0, 1'b0);
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      pop_expect(entry[i]);
    end
    expect_counts(0, 0, 1'b0, 1'b0);
    reg_read(AddrIrqStatus, value);
    if (value != (32'(1) << IrqCompletion)) begin
      $fatal(1, "IRQ_STATUS %h after completions", value);
    end
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Completion slots reserved by the active job, queued jobs and held entries
  // ---------------------------------------------------------------------------
  task automatic test_reservation();
    cmpl_t held  [$];
    cmpl_t entry;

    for (int unsigned i = 0; i < 10; i++) begin
      run_job(16'h0200 + 16'(i), entry);
      held.push_back(entry);
    end
    push_job(16'h0210);
    take_expect(16'h0210);
    for (int unsigned i = 0; i < 5; i++) begin
      expect_counts(i, 10, 1'b1, 1'b0);
      push_job(16'h0211 + 16'(i));
    end
    expect_counts(5, 10, 1'b1, 1'b1);
    push_refused(16'h02FF);
    reg_expect(AddrIrqStatus, (32'(1) << IrqOverflow) | (32'(1) << IrqCompletion));

    // One pop frees one slot
    pop_expect(held.pop_front());
    expect_counts(5, 9, 1'b1, 1'b0);
    push_job(16'h0216);
    expect_counts(6, 9, 1'b1, 1'b1);
    push_refused(16'h02FE);

    // Completing the active job keeps the total
    entry = random_cmpl(16'h0210, StatusPhyTimeout);
    writer_post(entry);
    held.push_back(entry);
    expect_counts(6, 10, 1'b0, 1'b1);
    for (int unsigned i = 0; i < 6; i++) begin
      take_expect(16'h0211 + 16'(i));
      entry = random_cmpl(16'h0211 + 16'(i), StatusOk);
      writer_post(entry);
      held.push_back(entry);
    end
    expect_counts(0, CmplDepth, 1'b0, 1'b1);
    push_refused(16'h02FD);
    while (held.size() > 0) begin
      pop_expect(held.pop_front());
    end
    expect_counts(0, 0, 1'b0, 1'b0);
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Abort with eight queued and the completion queue nearly full
  // ---------------------------------------------------------------------------
  task automatic test_abort_full();
    cmpl_t held[$];
    cmpl_t entry;
    int unsigned posted_before;
    int unsigned taken_before;
    longint first;

    for (int unsigned i = 0; i < 7; i++) begin
      run_job(16'h0300 + 16'(i), entry);
      held.push_back(entry);
    end
    push_job(16'h0310);
    take_expect(16'h0310);
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      push_job(16'h0320 + 16'(i));
    end
    expect_counts(QueueDepth, 7, 1'b1, 1'b1);

    // Nothing is posted while the aborted job is still running
    posted_before = count_posted;
    taken_before  = taken.size();
    command(CmdAbort);
    sweep_queue_job_ready = 1'b1;
    wait_cycles(20);
    if (count_posted != posted_before) begin
      $fatal(1, "FLUSHED entries posted before the running job completed");
    end
    expect_counts(0, 7, 1'b1, 1'b1);

    // The writer completes the running job, then eight FLUSHED follow in order
    entry = random_cmpl(16'h0310, StatusAborted);
    writer_post(entry);
    held.push_back(entry);
    wait_cycles(QueueDepth + 4);
    sweep_queue_job_ready = 1'b0;
    if (count_posted != posted_before + 1 + QueueDepth) begin
      $fatal(1, "%0d completions posted after abort, expected 9", count_posted - posted_before);
    end
    first = posted_cycle[posted_before];
    for (int unsigned i = 1; i <= QueueDepth; i++) begin
      if (posted_cycle[posted_before+i] != first + i) begin
        $fatal(1, "FLUSHED entry %0d not posted one per cycle", i);
      end
    end
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      held.push_back(flushed_cmpl(16'h0320 + 16'(i)));
    end
    expect_counts(0, CmplDepth, 1'b0, 1'b1);
    if (taken.size() != taken_before) begin
      $fatal(1, "a job was taken during the abort");
    end
    while (held.size() > 0) begin
      pop_expect(held.pop_front());
    end
    expect_counts(0, 0, 1'b0, 1'b0);
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Pushes after an abort, a second abort, and an abort with no job running
  // ---------------------------------------------------------------------------
  task automatic test_abort_cases();
    cmpl_t expected[$];
    cmpl_t entry;
    int unsigned posted_before;
    int unsigned taken_before;

    // A push after the abort runs once the FLUSHED entries are out
    push_job(16'h0400);
    take_expect(16'h0400);
    push_job(16'h0401);
    push_job(16'h0402);
    command(CmdAbort);
    push_job(16'h0403);
    expect_counts(1, 0, 1'b1, 1'b0);
    taken_before = taken.size();
    sweep_queue_job_ready = 1'b1;
    wait_cycles(10);
    if (taken.size() != taken_before) begin
      $fatal(1, "job offered while the aborted job was active");
    end
    posted_before = count_posted;
    entry = random_cmpl(16'h0400, StatusAborted);
    writer_post(entry);
    expected.push_back(entry);
    expected.push_back(flushed_cmpl(16'h0401));
    expected.push_back(flushed_cmpl(16'h0402));
    wait_cycles(8);
    sweep_queue_job_ready = 1'b0;
    if (taken.size() != taken_before + 1 || taken[$].job_id != 16'h0403) begin
      $fatal(1, "job pushed after the abort did not run");
    end
    if (count_posted != posted_before + 3 || taken_cycle[$] < posted_cycle[$]) begin
      $fatal(1, "job pushed after the abort ran before the FLUSHED entries");
    end
    entry = random_cmpl(16'h0403, StatusOk);
    writer_post(entry);
    expected.push_back(entry);
    expect_counts(0, 4, 1'b0, 1'b0);
    while (expected.size() > 0) begin
      pop_expect(expected.pop_front());
    end

    // A second abort also removes what was pushed after the first
    push_job(16'h0410);
    take_expect(16'h0410);
    push_job(16'h0411);
    command(CmdAbort);
    push_job(16'h0412);
    push_job(16'h0413);
    command(CmdAbort);
    expect_counts(0, 0, 1'b1, 1'b0);
    entry = random_cmpl(16'h0410, StatusAborted);
    writer_post(entry);
    expected.push_back(entry);
    for (int unsigned i = 1; i <= 3; i++) begin
      expected.push_back(flushed_cmpl(16'h0410 + 16'(i)));
    end
    take_none();
    expect_counts(0, 4, 1'b0, 1'b0);
    while (expected.size() > 0) begin
      pop_expect(expected.pop_front());
    end

    // With no job running the FLUSHED entries are posted at once
    push_job(16'h0420);
    push_job(16'h0421);
    push_job(16'h0422);
    posted_before = count_posted;
    command(CmdAbort);
    wait_cycles(6);
    if (count_posted != posted_before + 3 || posted_cycle[posted_before] > abort_cycle + 2) begin
      $fatal(1, "FLUSHED entries not posted at once");
    end
    take_none();
    for (int unsigned i = 0; i < 3; i++) begin
      pop_expect(flushed_cmpl(16'h0420 + 16'(i)));
    end

    // A second abort while FLUSHED entries drain adds nothing
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      push_job(16'h0430 + 16'(i));
    end
    posted_before = count_posted;
    command(CmdAbort);
    command(CmdAbort);
    wait_cycles(QueueDepth + 4);
    if (count_posted != posted_before + QueueDepth) begin
      $fatal(1, "%0d FLUSHED entries after two aborts, expected 8", count_posted - posted_before);
    end
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      pop_expect(flushed_cmpl(16'h0430 + 16'(i)));
    end
    expect_counts(0, 0, 1'b0, 1'b0);

    // A job offered in the cycle of the abort is not taken, and is FLUSHED
    push_job(16'h0440);
    push_job(16'h0441);
    push_job(16'h0442);
    taken_before = taken.size();
    fork
      command(CmdAbort);
      begin
        repeat (2) @(negedge clk);
        sweep_queue_job_ready = 1'b1;
        @(negedge clk);
        sweep_queue_job_ready = 1'b0;
      end
    join
    if (taken.size() != taken_before) begin
      $fatal(1, "job taken in the cycle of the abort");
    end
    expected.push_back(flushed_cmpl(16'h0440));
    expected.push_back(flushed_cmpl(16'h0441));
    expected.push_back(flushed_cmpl(16'h0442));
    wait_cycles(4);
    expect_counts(0, 3, 1'b0, 1'b0);
    while (expected.size() > 0) begin
      pop_expect(expected.pop_front());
    end

    // A completion posted in the cycle of the abort keeps its status
    push_job(16'h0450);
    take_expect(16'h0450);
    push_job(16'h0451);
    entry = random_cmpl(16'h0450, StatusOk);
    abort_met_post = 1'b0;
    fork
      command(CmdAbort);
      begin
        repeat (2) @(negedge clk);
        wr_queue_cmpl_valid = 1'b1;
        wr_queue_cmpl = entry;
        @(negedge clk);
        wr_queue_cmpl_valid = 1'b0;
      end
    join
    if (!abort_met_post) $fatal(1, "abort and post did not meet in one cycle");
    wait_cycles(4);
    expect_counts(0, 2, 1'b0, 1'b0);
    pop_expect(entry);
    pop_expect(flushed_cmpl(16'h0451));

    // An abort with nothing to do changes nothing
    posted_before = count_posted;
    command(CmdAbort);
    wait_cycles(4);
    if (count_posted != posted_before) begin
      $fatal(1, "an idle abort posted a completion");
    end
    expect_counts(0, 0, 1'b0, 1'b0);
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Pop on an empty queue and pop in the cycle of a post
  // ---------------------------------------------------------------------------
  task automatic test_pop();
    cmpl_t first;
    cmpl_t second;

    command(CmdPop);
    expect_counts(0, 0, 1'b0, 1'b0);

    run_job(16'h0500, first);
    push_job(16'h0501);
    take_expect(16'h0501);
    second = random_cmpl(16'h0501, StatusAxiWriteError);
    pop_met_post = 1'b0;

    // The pop pulse follows the SETUP cycle, the post is driven to meet it
    fork
      command(CmdPop);
      begin
        @(negedge clk);
        @(negedge clk);
        wr_queue_cmpl_valid = 1'b1;
        wr_queue_cmpl = second;
        @(negedge clk);
        wr_queue_cmpl_valid = 1'b0;
      end
    join
    if (!pop_met_post) begin
      $fatal(1, "pop and post did not meet in one cycle");
    end
    expect_counts(0, 1, 1'b0, 1'b0);
    pop_expect(second);
    expect_counts(0, 0, 1'b0, 1'b0);
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt causes, mask and write-one-to-clear
  // ---------------------------------------------------------------------------
  task automatic raise_cause(input int unsigned cause);
    cmpl_t entry;
    case (cause)
      IrqCompletion: begin
        run_job(16'h0600, entry);
        command(CmdPop);
      end
      IrqOverflow: begin
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          push_job(16'h0610 + 16'(i));
        end
        push_refused(16'h061F);
        command(CmdAbort);
        wait_cycles(QueueDepth + 2);
        repeat (QueueDepth) command(CmdPop);
        reg_write(AddrIrqStatus, 32'(1) << IrqCompletion);
      end
      IrqHalted: pulse(sweep_queue_halt);
      IrqSaturation: pulse(hist_regs_saturated);
      default: pulse(dlt_regs_stray_beat);
    endcase
    wait_cycles(2);
  endtask

  // Drive a cause one cycle before, in, or one cycle after the SETUP cycle of
  // its clear. A register write takes effect on the clock edge that ends its
  // SETUP cycle. HALTED and COMPLETION are seen one cycle after their inputs.
  task automatic clear_meets_cause(input int unsigned cause, input int offset, input cmpl_t entry);
    int lag = (cause == IrqHalted || cause == IrqCompletion) ? 1 : 0;
    fork
      begin
        repeat (3) @(negedge clk);
        reg_write(AddrIrqStatus, 32'(1) << cause);
      end
      begin
        repeat (4 + offset - lag) @(negedge clk);
        case (cause)
          IrqCompletion: begin
            wr_queue_cmpl_valid = 1'b1;
            wr_queue_cmpl = entry;
          end
          IrqHalted: sweep_queue_halt = 1'b1;
          IrqSaturation: hist_regs_saturated = 1'b1;
          default: dlt_regs_stray_beat = 1'b1;
        endcase
        @(negedge clk);
        wr_queue_cmpl_valid = 1'b0;
        sweep_queue_halt    = 1'b0;
        hist_regs_saturated = 1'b0;
        dlt_regs_stray_beat = 1'b0;
      end
    join
  endtask

  task automatic test_interrupts();
    logic [31:0] value;
    cmpl_t entry;

    for (int unsigned cause = 0; cause < 5; cause++) begin
      raise_cause(cause);
      reg_expect(AddrIrqStatus, 32'(1) << cause);
      if (irq !== 1'b0) $fatal(1, "irq high with a zero mask");

      reg_write(AddrIrqMask, IrqAll & ~(32'(1) << cause));
      wait_cycles(1);
      if (irq !== 1'b0) $fatal(1, "irq high for masked cause %0d", cause);
      reg_write(AddrIrqMask, 32'(1) << cause);
      wait_cycles(1);
      if (irq !== 1'b1) $fatal(1, "irq low for cause %0d", cause);

      // Writing zero or other bits leaves the cause set
      reg_write(AddrIrqStatus, 32'h0);
      reg_write(AddrIrqStatus, IrqAll & ~(32'(1) << cause));
      reg_expect(AddrIrqStatus, 32'(1) << cause);
      reg_write(AddrIrqStatus, 32'(1) << cause);
      reg_expect(AddrIrqStatus, 32'h0);
      wait_cycles(1);
      if (irq !== 1'b0) $fatal(1, "irq high after clearing cause %0d", cause);
      reg_write(AddrIrqMask, 32'h0);
    end

    // A halt stops the queue until RESUME, and a held level raises HALTED once
    expect_counts(0, 0, 1'b0, 1'b0);
    reg_read(AddrStatus, value);
    if (!value[StatusHalted]) $fatal(1, "STATUS.HALTED clear after a halt");
    push_job(16'h0620);
    take_none();
    reg_expect(AddrIrqStatus, 32'h0);
    command(CmdResume);
    reg_read(AddrStatus, value);
    if (value[StatusHalted]) $fatal(1, "STATUS.HALTED set after RESUME");
    take_expect(16'h0620);
    writer_post(random_cmpl(16'h0620, StatusOk));
    command(CmdPop);
    irq_clear_all();

    // A write of one in the cycle of the event keeps the bit set
    for (int unsigned cause = IrqCompletion; cause <= IrqStray; cause++) begin
      if (cause == IrqOverflow) continue;
      for (int offset = -1; offset <= 1; offset++) begin
        entry = random_cmpl(16'h0630, StatusOk);
        irq_clear_all();
        if (cause == IrqCompletion) begin
          push_job(16'h0630);
          take_expect(16'h0630);
          irq_clear_all();
        end
        clear_meets_cause(cause, offset, entry);
        reg_expect(AddrIrqStatus, (offset < 0) ? 32'h0 : 32'(1) << cause);
        if (cause == IrqCompletion) command(CmdPop);
        if (cause == IrqHalted) command(CmdResume);
      end
    end
    irq_clear_all();

    // Several causes and the mask
    pulse(hist_regs_saturated);
    pulse(dlt_regs_stray_beat);
    reg_write(AddrIrqMask, 32'(1) << IrqSaturation);
    wait_cycles(1);
    if (irq !== 1'b1) $fatal(1, "irq low with saturation unmasked");
    reg_write(AddrIrqStatus, 32'(1) << IrqSaturation);
    wait_cycles(1);
    if (irq !== 1'b0) $fatal(1, "irq high with only a masked cause left");
    reg_expect(AddrIrqStatus, 32'(1) << IrqStray);
    reg_write(AddrIrqMask, 32'h0);
    reg_write(AddrCmd, 32'(1) << CmdClearCounters);
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  task automatic hold_level(ref logic signal_ref, input int unsigned cycles);
    @(negedge clk);
    signal_ref = 1'b1;
    repeat (cycles) @(negedge clk);
    signal_ref = 1'b0;
  endtask

  task automatic test_counters();
    repeat (3) pulse(sweep_regs_page_done);
    repeat (5) pulse(dlt_regs_read_done);
    repeat (2) pulse(dlt_regs_stray_beat);
    hold_level(seq_regs_dout_hold, 7);
    hold_level(dlt_regs_stall, 4);
    fork
      hold_level(dlt_regs_read_done, 6);
      hold_level(sweep_regs_page_done, 9);
    join
    reg_expect(AddrCntPages, 32'd12);
    reg_expect(AddrCntReads, 32'd11);
    reg_expect(AddrCntStray, 32'd2);
    reg_expect(AddrCntDoutHold, 32'd7);
    reg_expect(AddrCntStall, 32'd4);

    // Counting goes on during register reads
    fork
      reg_expect(AddrCntStall, 32'd4);
      hold_level(dlt_regs_stall, 3);
    join
    reg_expect(AddrCntStall, 32'd7);

    command(CmdClearCounters);
    for (int unsigned i = 0; i < 5; i++) begin
      reg_expect(AddrCntPages + 16'(4 * i), 32'h0);
    end

    // An event in the clear cycle is lost, one in the next cycle counts
    for (int unsigned phase = 0; phase < 2; phase++) begin
      fork
        command(CmdClearCounters);
        begin
          repeat (phase + 1) @(negedge clk);
          sweep_regs_page_done = 1'b1;
          dlt_regs_read_done   = 1'b1;
          dlt_regs_stray_beat  = 1'b1;
          seq_regs_dout_hold   = 1'b1;
          dlt_regs_stall       = 1'b1;
          @(negedge clk);
          sweep_regs_page_done = 1'b0;
          dlt_regs_read_done   = 1'b0;
          dlt_regs_stray_beat  = 1'b0;
          seq_regs_dout_hold   = 1'b0;
          dlt_regs_stall       = 1'b0;
        end
      join
      for (int unsigned i = 0; i < 5; i++) begin
        reg_expect(AddrCntPages + 16'(4 * i), 32'(phase));
      end
    end
    command(CmdClearCounters);
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Command tables
  // ---------------------------------------------------------------------------
  task automatic table_write_expect(input logic [15:0] addr, input table_sel_e table_sel,
                                    input int unsigned index, input bit word,
                                    input logic [31:0] data, input logic [31:0] mask);
    table_write_t seen;
    int unsigned previous = table_write_log.size();
    int unsigned reads_before = table_read_log.size();
    logic [31:0] readback;

    reg_write(addr, data);
    wait_cycles(1);
    if (table_write_log.size() != previous + 1) begin
      $fatal(1, "table write to %h not forwarded", addr);
    end
    seen = table_write_log[previous];
    if (seen.table_sel != table_sel || seen.index != 7'(index) || seen.word != word
        || seen.data != (data & mask)) begin
      $fatal(1, "table write to %h forwarded as %p", addr, seen);
    end

    reg_read(addr, readback);
    if (readback != (data & mask)) begin
      $fatal(1, "table read of %h returned %h, expected %h", addr, readback, data & mask);
    end
    if (table_read_log.size() != reads_before + 1) begin
      $fatal(1, "table read of %h not forwarded", addr);
    end
    seen = table_read_log[reads_before];
    if (seen.table_sel != table_sel || seen.index != 7'(index) || seen.word != word) begin
      $fatal(1, "table read of %h forwarded as %p", addr, seen);
    end
  endtask

  task automatic test_tables();
    int unsigned levels[] = '{0, 1, 13, 24, 25};
    int unsigned templates[] = '{0, 1, 63, 64, 126, 127};
    int unsigned writes_before;
    logic [31:0] value;

    foreach (levels[i]) begin
      table_write_expect(AddrLevel + 16'(8 * levels[i]), TableLevel, levels[i], 1'b0, 32'hFFFF_FFFF,
                         level_mask(1'b0));
      table_write_expect(AddrLevel + 16'(8 * levels[i] + 4), TableLevel, levels[i], 1'b1,
                         32'hFFFF_FFFF, level_mask(1'b1));
      table_write_expect(AddrLevel + 16'(8 * levels[i]), TableLevel, levels[i], 1'b0, $urandom,
                         level_mask(1'b0));
      table_write_expect(AddrLevel + 16'(8 * levels[i] + 4), TableLevel, levels[i], 1'b1, $urandom,
                         level_mask(1'b1));
    end
    for (int unsigned m = 0; m < ModeCount; m++) begin
      table_write_expect(AddrMode + 16'(4 * m), TableMode, m, 1'b0, 32'hFFFF_FFFF, field_mask(6, 0
                         ) | field_mask(14, 8));
      table_write_expect(AddrMode + 16'(4 * m), TableMode, m, 1'b0, $urandom, field_mask(6, 0
                         ) | field_mask(14, 8));
    end
    foreach (templates[i]) begin
      table_write_expect(AddrTemplate + 16'(4 * templates[i]), TableTemplate, templates[i], 1'b0,
                         32'hFFFF_FFFF, field_mask(15, 0));
      table_write_expect(AddrTemplate + 16'(4 * templates[i]), TableTemplate, templates[i], 1'b0,
                         $urandom, field_mask(15, 0));
    end

    // Writes are refused while a job is queued or active, reads still work
    writes_before = count_table_write;
    push_job(16'h0700);
    reg_write_refused(AddrTemplate, 32'h0000_1111);
    reg_write_refused(AddrLevel + 16'h4, 32'h0000_1111);
    reg_write_refused(AddrMode, 32'h0000_1111);
    take_expect(16'h0700);
    reg_write_refused(AddrTemplate + 16'h1FC, 32'h0000_2222);
    reg_read(AddrTemplate + 16'h1FC, value);
    if (value != template_store[127] || count_table_write != writes_before) begin
      $fatal(1, "table write while busy had an effect");
    end
    writer_post(random_cmpl(16'h0700, StatusOk));
    table_write_expect(AddrTemplate, TableTemplate, 0, 1'b0, 32'h0000_A5A5, field_mask(15, 0));
    command(CmdPop);
    irq_clear_all();

    // A pending restore shows in STATUS and locks the tables until it is discarded
    writes_before = count_table_write;
    seq_regs_restore_pending = 1'b1;
    status_read(value);
    if (!value[StatusRestorePending]) $fatal(1, "STATUS does not show the pending restore");
    reg_write_refused(AddrTemplate, 32'h0000_3333);
    reg_write_refused(AddrLevel, 32'h0000_3333);
    if (count_table_write != writes_before) $fatal(1, "table write while a restore is pending");
    push_job(16'h0701);
    take_expect(16'h0701);
    command(CmdDiscardRestore);
    wait_cycles(2);
    if (count_discard != 0) $fatal(1, "discard taken while a job is active");
    writer_post(random_cmpl(16'h0701, StatusOk));
    command(CmdPop);
    command(CmdDiscardRestore);
    wait_cycles(2);
    if (count_discard != 1) $fatal(1, "%0d discard pulses, expected 1", count_discard);
    seq_regs_restore_pending = 1'b0;
    status_read(value);
    if (value[StatusRestorePending]) $fatal(1, "STATUS still shows a pending restore");
    table_write_expect(AddrTemplate, TableTemplate, 0, 1'b0, 32'h0000_5A5A, field_mask(15, 0));
    irq_clear_all();
  endtask

  always @(posedge clk) begin
    if (regs_seq_restore_discard) count_discard++;
  end

  // ---------------------------------------------------------------------------
  // Histogram and above-range reads
  // ---------------------------------------------------------------------------
  task automatic test_hist_reads();
    int unsigned bin_list[] = '{0, 1, 127, 128, 254, 255};
    logic [31:0] value;
    bit error;
    int unsigned waits;
    int unsigned min_waits = MaxWaits;
    int unsigned max_waits = 0;
    logic [15:0] addr;

    for (int unsigned set = 0; set < SetCount; set++) begin
      for (int unsigned ctx = 0; ctx < 2; ctx++) begin
        foreach (bin_list[i]) begin
          apb_access(1'b0, AddrHist + 16'(16'h800 * set + 16'h400 * ctx + 4 * bin_list[i]), '0, '0,
                     value, error, waits);
          if (error || waits == 0 || value != hist_value(1'(set), 1'(ctx), 9'(bin_list[i]))) begin
            $fatal(1, "bin %0d of context %0d set %0d: %h, error %0d, %0d waits", bin_list[i], ctx,
                   set, value, error, waits);
          end
          min_waits = (waits < min_waits) ? waits : min_waits;
          max_waits = (waits > max_waits) ? waits : max_waits;
        end
        apb_access(1'b0, AddrAbove + 16'(8 * set + 4 * ctx), '0, '0, value, error, waits);
        if (error || waits == 0 || value != hist_value(1'(set), 1'(ctx), 9'(AboveBin))) begin
          $fatal(1, "above count of context %0d set %0d: %h, error %0d", ctx, set, value, error);
        end
      end
    end
    if (max_waits <= min_waits) begin
      $fatal(1, "histogram read latency never varied");
    end

    // Random bin_list back to back with other registers
    for (int unsigned i = 0; i < 64; i++) begin
      addr = AddrHist + 16'(4 * $urandom_range(0, 1023));
      apb_access(1'b0, addr, '0, '0, value, error, waits);
      if (error || value != hist_value(addr[11], addr[10], {1'b0, addr[9:2]})) begin
        $fatal(1, "read of %h returned %h", addr, value);
      end
      reg_expect(AddrId, IdValue);
    end
  endtask

  // ---------------------------------------------------------------------------
  // STATUS fields and LLR registers
  // ---------------------------------------------------------------------------
  task automatic test_status_llr();
    llr_result_t result;
    logic [31:0] value;

    // Busy inputs
    for (int unsigned i = 0; i < 7; i++) begin
      {fetch_regs_busy, wr_regs_busy, llr_regs_busy, hist_regs_busy, dlt_regs_busy, seq_regs_busy,
       sweep_regs_busy} = 7'(1) << i;
      reg_expect(AddrStatus, (i < 5) ? 32'h1 : 32'h2);
    end
    {fetch_regs_busy, wr_regs_busy, llr_regs_busy, hist_regs_busy, dlt_regs_busy, seq_regs_busy,
     sweep_regs_busy} = '0;

    // Set states
    hist_regs_set_state = {SetHeld, SetDrain};
    reg_expect(AddrStatus, 32'h0E00_0000);
    hist_regs_set_state = {SetFill, SetHeld};
    reg_expect(AddrStatus, 32'h0700_0000);
    hist_regs_set_state = {SetFree, SetFree};

    // Queue fields
    push_job(16'h0800);
    reg_expect(AddrStatus, 32'h0000_0100);
    take_expect(16'h0800);
    reg_expect(AddrStatus, 32'h0000_0020);
    writer_post(random_cmpl(16'h0800, StatusOk));
    reg_expect(AddrStatus, 32'h0001_0010);
    pulse(sweep_queue_halt);
    reg_expect(AddrStatus, 32'h0001_0014);
    command(CmdResume);
    command(CmdPop);
    reg_expect(AddrStatus, 32'h0000_0000);
    irq_clear_all();

    // LLR results
    for (int round = 0; round < 4; round++) begin
      result = '1;
      if (round != 0) begin
        result.valid  = 1'($urandom);
        result.valley = 8'($urandom);
        result.zero_a = 8'($urandom);
        result.zero_b = 8'($urandom);
        for (int unsigned k = 0; k < SoftCount; k++) result.soft_level[k] = 8'($urandom);
        for (int unsigned k = 0; k < RegionCount; k++) begin
          result.llr[k]   = 16'($urandom);
          result.sum_a[k] = {8'($urandom), 32'($urandom)};
          result.sum_b[k] = {8'($urandom), 32'($urandom)};
        end
      end
      llr_regs_result = result;
      reg_expect(AddrLlrValley, {23'd0, result.valid, result.valley});
      reg_expect(
          AddrLlrSoft0, {
          result.soft_level[3], result.soft_level[2], result.soft_level[1], result.soft_level[0]});
      reg_expect(AddrLlrSoft1, {
                 8'd0, result.soft_level[6], result.soft_level[5], result.soft_level[4]});
      reg_expect(AddrLlrFlags, {16'd0, result.zero_b, result.zero_a});
      for (int unsigned k = 0; k < RegionCount; k++) begin
        reg_expect(AddrLlr0 + 16'(4 * k), {16'd0, result.llr[k]});
      end
    end
    llr_regs_result = '0;
    reg_read(AddrLlrValley, value);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic against a reference queue
  // ---------------------------------------------------------------------------
  logic  [15:0] model_queued    [$];
  logic  [15:0] model_flushed   [$];
  cmpl_t        model_cmpl      [$];
  bit           model_active;
  logic  [15:0] model_active_id;
  bit           model_halted;

  function automatic bit model_full();
    return model_queued.size() == QueueDepth
        || (int'(model_active) + model_queued.size() + model_flushed.size() + model_cmpl.size())
        >= CmplDepth;
  endfunction

  task automatic model_check();
    logic [31:0] status;
    cmpl_t head;

    if (!model_active) begin
      while (model_flushed.size() > 0) begin
        model_cmpl.push_back(flushed_cmpl(model_flushed.pop_front()));
      end
    end
    status_read(status);
    if (status[StatusHalted] != model_halted || status[StatusQueueFull] != model_full()
        || status[StatusJobActive] != model_active || status[11:8] != 4'(model_queued.size())
        || status[20:16] != 5'(model_cmpl.size())
        || status[StatusCompValid] != (model_cmpl.size() != 0)) begin
      $fatal(1, "STATUS %h: model halted %0d full %0d active %0d queued %0d completions %0d",
             status, model_halted, model_full(), model_active, model_queued.size(),
             model_cmpl.size());
    end
    head = (model_cmpl.size() != 0) ? model_cmpl[0] : '0;
    expect_head(head);
  endtask

  task automatic test_random();
    logic        [15:0] next_id = 16'h1000;
    int unsigned        choice;
    bit                 took;
    desc_t              job;
    cmpl_t              entry;
    int unsigned        posted_expected;
    int unsigned        posted_before = count_posted;

    model_queued.delete();
    model_flushed.delete();
    model_cmpl.delete();
    model_active = 1'b0;
    model_halted = 1'b0;
    posted_expected = 0;

    for (int unsigned op = 0; op < RandomOps; op++) begin
      choice = $urandom_range(0, 99);
      if (choice < 30) begin
        if (model_full()) begin
          push_refused(next_id);
        end else begin
          push_job(next_id);
          model_queued.push_back(next_id);
        end
        next_id++;
      end else if (choice < 50) begin
        sweep_take(took, job);
        if (!model_active && !model_halted && model_queued.size() != 0) begin
          if (!took || job.job_id != model_queued[0]) begin
            $fatal(1, "expected job %h to be taken", model_queued[0]);
          end
          model_active_id = model_queued.pop_front();
          model_active = 1'b1;
        end else if (took) begin
          $fatal(1, "job %h taken, none expected", job.job_id);
        end
      end else if (choice < 65) begin
        if (model_active) begin
          entry = random_cmpl(model_active_id, status_e'($urandom_range(0, 7)));
          writer_post(entry);
          model_cmpl.push_back(entry);
          model_active = 1'b0;
          posted_expected++;
        end
      end else if (choice < 85) begin
        command(CmdPop);
        if (model_cmpl.size() != 0) begin
          void'(model_cmpl.pop_front());
        end
      end else if (choice < 90) begin
        command(CmdAbort);
        posted_expected += model_queued.size();
        while (model_queued.size() > 0) begin
          model_flushed.push_back(model_queued.pop_front());
        end
      end else if (choice < 93) begin
        pulse(sweep_queue_halt);
        model_halted = 1'b1;
      end else if (choice < 97) begin
        command(CmdResume);
        model_halted = 1'b0;
      end else begin
        if (model_active || model_queued.size() != 0) begin
          reg_write_refused(AddrTemplate + 16'(4 * $urandom_range(0, 127)), $urandom);
        end else begin
          reg_write(AddrTemplate + 16'(4 * $urandom_range(0, 127)), $urandom);
        end
      end
      wait_cycles(20);
      model_check();
    end
    if (count_posted - posted_before != posted_expected) begin
      $fatal(1, "%0d completions posted, expected %0d", count_posted - posted_before,
             posted_expected);
    end

    // Drain
    if (model_halted) command(CmdResume);
    command(CmdAbort);
    if (model_active) writer_post(random_cmpl(model_active_id, StatusAborted));
    wait_cycles(20);
    drain_completions();
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // RESUME against a halt
  // ---------------------------------------------------------------------------
  // The queue starts halted with one job waiting. The halt is pulsed from two
  // cycles before to two cycles after the cycle in which the RESUME pulse
  // reaches the queue, and a halt in that cycle or later leaves it halted.
  task automatic test_resume_meets_halt();
    logic [31:0] status;
    logic [15:0] job_id;
    bit          halted;
    bit          met = 1'b0;

    for (int unsigned offset = 0; offset < 5; offset++) begin
      job_id = 16'h0700 + 16'(offset);
      pulse(sweep_queue_halt);
      push_job(job_id);
      take_none();

      fork
        command(CmdResume);
        begin
          repeat (offset) @(negedge clk);
          pulse(sweep_queue_halt);
        end
      join
      wait_cycles(2);

      halted = halt_cycle >= resume_cycle;
      met |= halt_cycle == resume_cycle;
      status_read(status);
      if (status[StatusHalted] != halted) begin
        $fatal(1, "halt %0d cycles after RESUME: STATUS.HALTED %0d, expected %0d",
               halt_cycle - resume_cycle, status[StatusHalted], halted);
      end
      if (halted) begin
        take_none();
        command(CmdResume);
      end
      take_expect(job_id);
      writer_post(random_cmpl(job_id, StatusOk));
      command(CmdPop);
    end

    if (!met) $fatal(1, "no halt met the RESUME pulse");
    expect_counts(0, 0, 1'b0, 1'b0);
    irq_clear_all();
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic reset_stubs();
    hist_busy = 1'b0;
    hist_latency = 0;
    taken.delete();
    taken_cycle.delete();
  endtask

  // A transfer that starts in reset completes after the release
  task automatic test_access_in_reset();
    @(negedge clk);
    rst_n       = 1'b0;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = AddrVersion;
    @(negedge clk);
    apb_penable = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (apb_pready !== 1'b0 || irq !== 1'b0) begin
        $fatal(1, "pready or irq high in reset");
      end
    end
    reset_stubs();
    rst_n = 1'b1;
    @(posedge clk);
    if (apb_pready !== 1'b0) $fatal(1, "pready high in the release cycle");
    @(posedge clk);
    if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== VersionValue) begin
      $fatal(1, "transfer from reset: ready %0d error %0d data %h", apb_pready, apb_pslverr,
             apb_prdata);
    end
    #1;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // A transfer whose SETUP cycle is the first cycle after the release
  task automatic test_access_after_reset();
    logic [31:0] data;
    bit error;
    int unsigned waits;

    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    reset_stubs();
    fork
      apb_access(1'b1, AddrDesc0 + 16'h8, 32'hCAFE_F00D, 4'hF, data, error, waits);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    if (error || waits != 0)
      $fatal(1, "first write after reset: error %0d waits %0d", error, waits);
    reg_expect(AddrDesc0 + 16'h8, 32'hCAFE_F00D);
    reg_write(AddrDesc0 + 16'h8, 32'h0);
  endtask

  // Reset in mid traffic returns the queue and registers to reset values
  task automatic test_reset_in_traffic();
    cmpl_t entry;
    run_job(16'h0900, entry);
    push_job(16'h0901);
    take_expect(16'h0901);
    push_job(16'h0902);
    push_job(16'h0903);
    pulse(sweep_queue_halt);
    pulse(dlt_regs_stray_beat);
    reg_write(AddrIrqMask, IrqAll);
    reg_write(AddrWatchdog, 32'h1234);
    reg_write(AddrDesc0 + 16'h2C, 32'h5555_AAAA);
    if (irq !== 1'b1) $fatal(1, "irq low before the reset");
    fork
      begin
        logic [31:0] data;
        bit error;
        int unsigned waits;
        apb_access(1'b0, AddrHist + 16'h0C04, '0, '0, data, error, waits);
      end
      begin
        @(posedge regs_hist_read_valid);
        @(negedge clk);
        rst_n = 1'b0;
        wait_cycles(3);
        reset_stubs();
        rst_n = 1'b1;
      end
    join
    wait_cycles(2);
    test_reset_values();
    take_none();
    if (irq !== 1'b0) $fatal(1, "irq high after the reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    foreach (level_store[i]) level_store[i] = '{32'h0, 32'h0};
    foreach (mode_store[i]) mode_store[i] = 32'h0;
    foreach (template_store[i]) template_store[i] = 32'h0;

    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);

    test_reset_values();
    test_read_write();
    test_slverr();
    test_cmd_decode();
    test_descriptor();
    test_queue_full();
    test_reservation();
    test_abort_full();
    test_abort_cases();
    test_pop();
    test_interrupts();
    test_counters();
    test_tables();
    test_hist_reads();
    test_status_llr();
    test_random();
    test_resume_meets_halt();
    test_reset_in_traffic();
    test_access_in_reset();
    test_access_after_reset();
    test_reset_values();

    $display("PASS regs");
    $finish;
  end

endmodule
