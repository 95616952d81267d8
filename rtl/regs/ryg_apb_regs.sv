// =============================================================================
// ryg_apb_regs.sv
// APB register file, commands and interrupts
// =============================================================================

module ryg_apb_regs
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                   apb_psel,
    input  logic                   apb_penable,
    input  logic                   apb_pwrite,
    input  logic [ApbAddrBits-1:0] apb_paddr,
    input  logic [ApbDataBits-1:0] apb_pwdata,
    input  logic [            3:0] apb_pstrb,
    // Protection attributes carry no meaning for this slave
    // verilator lint_off UNUSEDSIGNAL
    input  logic [            2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ApbDataBits-1:0] apb_prdata,
    output logic                   apb_pready,
    output logic                   apb_pslverr,
    output logic                   irq,

    // Job queue
    output logic        regs_queue_push,
    output desc_t       regs_queue_desc,
    output logic        regs_queue_pop,
    output logic        regs_queue_resume,
    output logic        regs_engine_abort,
    input  logic        queue_regs_full,
    input  logic        queue_regs_cmpl_valid,
    // The reserved field of the entry always reads as zero
    // verilator lint_off UNUSEDSIGNAL
    input  cmpl_t       queue_regs_cmpl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic  [3:0] queue_regs_desc_count,
    input  logic  [4:0] queue_regs_cmpl_count,
    input  logic        queue_regs_halted,
    input  logic        queue_regs_cmpl_posted,
    input  logic        queue_regs_job_active,

    // Command tables
    output logic                regs_seq_table_write_valid,
    output table_write_t        regs_seq_table_write,
    output logic                regs_seq_table_read_valid,
    output table_write_t        regs_seq_table_read,
    input  logic                seq_regs_table_read_data_valid,
    input  logic         [31:0] seq_regs_table_read_data,
    output logic         [31:0] regs_seq_watchdog,

    // Histogram readback and set release
    output logic                           regs_hist_read_valid,
    output hist_host_addr_t                regs_hist_read_addr,
    input  logic                           hist_regs_read_ready,
    input  logic                           hist_regs_read_data_valid,
    input  logic            [ BinBits-1:0] hist_regs_read_data,
    output logic            [SetCount-1:0] regs_hist_release,
    input  set_state_e      [SetCount-1:0] hist_regs_set_state,
    input  logic                           hist_regs_saturated,

    // Region sums are reported in the job record only
    // verilator lint_off UNUSEDSIGNAL
    input llr_result_t llr_regs_result,
    // verilator lint_on UNUSEDSIGNAL

    // Busy levels and counter events
    input logic sweep_regs_busy,
    input logic seq_regs_busy,
    input logic dlt_regs_busy,
    input logic hist_regs_busy,
    input logic llr_regs_busy,
    input logic wr_regs_busy,
    input logic fetch_regs_busy,
    input logic sweep_regs_page_done,
    input logic dlt_regs_read_done,
    input logic dlt_regs_stray_beat,
    input logic dlt_regs_stall,
    input logic seq_regs_dout_hold,

    // Pending restore
    input  logic seq_regs_restore_pending,
    output logic regs_seq_restore_discard
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned WordAddrLsb = 2;
  localparam int unsigned CoreSpanBits = 7;
  localparam int unsigned CoreWordBits = CoreSpanBits - WordAddrLsb;
  localparam int unsigned AboveSpanBits = 4;
  localparam int unsigned DescSpanBits = 6;
  localparam int unsigned DescWordBits = DescSpanBits - WordAddrLsb;
  localparam int unsigned DescRegionBit = 8;
  localparam int unsigned LevelSpanBits = 8;
  localparam int unsigned ModeSpanBits = 4;
  localparam int unsigned TemplateSpanBits = 9;
  localparam int unsigned HistSpanBits = 12;
  localparam int unsigned HistSetBit = 11;
  localparam int unsigned HistContextBit = 10;
  localparam int unsigned AboveSetBit = 3;
  localparam int unsigned AboveContextBit = 2;
  localparam int unsigned LevelWordBit = 2;
  localparam int unsigned LevelIndexLsb = 3;

  localparam logic [ApbAddrBits-1:0] AboveBase = 16'h0080;
  localparam logic [ApbAddrBits-1:0] DescBase = 16'h0100;
  localparam logic [ApbAddrBits-1:0] LevelBase = 16'h0400;
  localparam logic [ApbAddrBits-1:0] ModeBase = 16'h0500;
  localparam logic [ApbAddrBits-1:0] TemplateBase = 16'h0800;
  localparam logic [ApbAddrBits-1:0] HistBase = 16'h1000;

  localparam logic [CoreWordBits-1:0] WordId = 5'd0;
  localparam logic [CoreWordBits-1:0] WordVersion = 5'd1;
  localparam logic [CoreWordBits-1:0] WordCmd = 5'd2;
  localparam logic [CoreWordBits-1:0] WordStatus = 5'd3;
  localparam logic [CoreWordBits-1:0] WordIrqStatus = 5'd4;
  localparam logic [CoreWordBits-1:0] WordIrqMask = 5'd5;
  localparam logic [CoreWordBits-1:0] WordWatchdog = 5'd6;
  localparam logic [CoreWordBits-1:0] WordCompLo = 5'd8;
  localparam logic [CoreWordBits-1:0] WordCompHi = 5'd9;
  localparam logic [CoreWordBits-1:0] WordCntPages = 5'd12;
  localparam logic [CoreWordBits-1:0] WordCntReads = 5'd13;
  localparam logic [CoreWordBits-1:0] WordCntStray = 5'd14;
  localparam logic [CoreWordBits-1:0] WordCntDoutHold = 5'd15;
  localparam logic [CoreWordBits-1:0] WordCntStall = 5'd16;
  localparam logic [CoreWordBits-1:0] WordLlrValley = 5'd20;
  localparam logic [CoreWordBits-1:0] WordLlrSoft0 = 5'd21;
  localparam logic [CoreWordBits-1:0] WordLlrSoft1 = 5'd22;
  localparam logic [CoreWordBits-1:0] WordLlrFlags = 5'd23;
  localparam logic [1:0] LlrWordGroup = 2'b11;

  localparam logic [ApbDataBits-1:0] IdValue = 32'h5259_4752;
  localparam logic [ApbDataBits-1:0] VersionValue = 32'h0001_0001;

  // Writable bits of the descriptor words and command table words
  localparam int unsigned DescWords = 12;
  localparam logic [DescWords-1:0][ApbDataBits-1:0] DescMask = {
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h0003_FFFF,
    32'h000F_FFFF,
    32'h0FFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF
  };
  localparam logic [ApbDataBits-1:0] LevelWord0Mask = 32'h87F3_7F7F;
  localparam logic [ApbDataBits-1:0] LevelWord1Mask = 32'h00FF_FFFF;
  localparam logic [ApbDataBits-1:0] ModeMask = 32'h0000_7F7F;
  localparam logic [ApbDataBits-1:0] TemplateMask = 32'h0000_FFFF;

  // CMD bits
  localparam int unsigned CmdPush = 0;
  localparam int unsigned CmdAbort = 1;
  localparam int unsigned CmdPop = 2;
  localparam int unsigned CmdResume = 3;
  localparam int unsigned CmdClearCounters = 4;
  localparam int unsigned CmdReleaseSet0 = 5;
  localparam int unsigned CmdReleaseSet1 = 6;
  localparam int unsigned CmdDiscardRestore = 7;

  // Interrupt causes
  localparam int unsigned IrqCount = 5;
  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqOverflow = 1;
  localparam int unsigned IrqHalted = 2;
  localparam int unsigned IrqSaturation = 3;
  localparam int unsigned IrqStray = 4;

  // Event counters
  localparam int unsigned CounterCount = 5;
  localparam int unsigned CounterBits = 32;
  localparam int unsigned CntPages = 0;
  localparam int unsigned CntReads = 1;
  localparam int unsigned CntStray = 2;
  localparam int unsigned CntDoutHold = 3;
  localparam int unsigned CntStall = 4;

  typedef struct packed {
    logic [3:0] reserved_31_28;
    set_state_e set1_state;
    set_state_e set0_state;
    logic [2:0] reserved_23_21;
    logic [4:0] comp_count;
    logic [3:0] reserved_15_12;
    logic [3:0] desc_count;
    logic       reserved_7;
    logic       restore_pending;
    logic       job_active;
    logic       comp_valid;
    logic       queue_full;
    logic       halted;
    logic       axi_busy;
    logic       engine_busy;
  } status_reg_t;

  typedef enum logic [2:0] {
    ApbIdle,
    ApbReply,
    ApbTableWait,
    ApbHistRequest,
    ApbHistWait
  } apb_state_e;

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  apb_state_e                                          apb_state_q;
  apb_state_e                                          apb_state_d;
  logic                                                pready_q;
  logic                                                pslverr_q;
  logic            [ ApbDataBits-1:0]                  prdata_q;
  logic                                                prdata_enable_q;
  logic            [ ApbDataBits-1:0]                  table_mask_q;

  logic            [   DescWords-1:0][           31:0] desc_q;
  logic            [    IrqCount-1:0]                  irq_status_q;
  logic            [    IrqCount-1:0]                  irq_status_d;
  logic            [    IrqCount-1:0]                  irq_mask_q;
  logic            [    IrqCount-1:0]                  irq_mask_d;
  logic                                                irq_q;
  logic                                                halted_seen_q;
  logic            [ ApbDataBits-1:0]                  watchdog_q;
  logic            [CounterCount-1:0][CounterBits-1:0] counter_q;

  logic                                                push_q;
  logic                                                pop_q;
  logic                                                resume_q;
  logic                                                abort_q;
  logic            [    SetCount-1:0]                  release_q;
  logic                                                discard_q;
  logic                                                table_write_valid_q;
  logic                                                table_read_valid_q;
  table_write_t                                        table_request_q;
  logic                                                hist_read_valid_q;
  hist_host_addr_t                                     hist_read_addr_q;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                                                aligned;
  logic                                                region_core;
  logic                                                region_above;
  logic                                                region_desc;
  logic                                                region_level;
  logic                                                region_mode;
  logic                                                region_template;
  logic                                                region_hist;
  logic            [CoreWordBits-1:0]                  core_word;
  logic            [DescWordBits-1:0]                  desc_word;
  logic                                                desc_hit;
  logic                                                level_hit;
  logic                                                table_hit;
  logic                                                cmd_hit;

  assign aligned = (apb_paddr[WordAddrLsb-1:0] == '0);
  assign region_core = (apb_paddr[ApbAddrBits-1:CoreSpanBits] == '0);
  assign region_above = (apb_paddr[ApbAddrBits-1:AboveSpanBits]
                         == AboveBase[ApbAddrBits-1:AboveSpanBits]);
  assign region_desc = (apb_paddr[ApbAddrBits-1:DescSpanBits]
                        == DescBase[ApbAddrBits-1:DescSpanBits]);
  assign region_level = (apb_paddr[ApbAddrBits-1:LevelSpanBits]
                         == LevelBase[ApbAddrBits-1:LevelSpanBits]);
  assign region_mode = (apb_paddr[ApbAddrBits-1:ModeSpanBits]
                        == ModeBase[ApbAddrBits-1:ModeSpanBits]);
  assign region_template = (apb_paddr[ApbAddrBits-1:TemplateSpanBits]
                            == TemplateBase[ApbAddrBits-1:TemplateSpanBits]);
  assign region_hist = (apb_paddr[ApbAddrBits-1:HistSpanBits]
                        == HistBase[ApbAddrBits-1:HistSpanBits]);

  assign core_word = apb_paddr[CoreSpanBits-1:WordAddrLsb];
  assign desc_word = apb_paddr[DescSpanBits-1:WordAddrLsb];
  assign desc_hit = region_desc && (desc_word < DescWordBits'(DescWords));
  assign level_hit = region_level
      && (apb_paddr[LevelSpanBits-1:LevelIndexLsb] < (LevelSpanBits - LevelIndexLsb)'(LevelEntries));
  assign table_hit = level_hit || region_mode || region_template;
  assign cmd_hit = region_core && (core_word == WordCmd);

  // ---------------------------------------------------------------------------
  // Read values of the single registers
  // ---------------------------------------------------------------------------
  status_reg_t                   status_word;
  logic        [ApbDataBits-1:0] comp_lo_word;
  logic        [ApbDataBits-1:0] comp_hi_word;
  logic        [ApbDataBits-1:0] core_read_data;
  logic                          core_mapped;
  logic                          core_writable;

  always_comb begin
    status_word = '0;
    status_word.engine_busy = sweep_regs_busy || seq_regs_busy || dlt_regs_busy
                              || hist_regs_busy || llr_regs_busy;
    status_word.axi_busy = wr_regs_busy || fetch_regs_busy;
    status_word.halted = queue_regs_halted;
    status_word.queue_full = queue_regs_full;
    status_word.comp_valid = queue_regs_cmpl_valid;
    status_word.job_active = queue_regs_job_active;
    status_word.restore_pending = seq_regs_restore_pending;
    status_word.desc_count = queue_regs_desc_count;
    status_word.comp_count = queue_regs_cmpl_count;
    status_word.set0_state = hist_regs_set_state[0];
    status_word.set1_state = hist_regs_set_state[1];
  end

  always_comb begin
    comp_lo_word = '0;
    comp_hi_word = '0;
    if (queue_regs_cmpl_valid) begin
      comp_lo_word = {
        queue_regs_cmpl.valley,
        queue_regs_cmpl.saturated,
        queue_regs_cmpl.held,
        queue_regs_cmpl.set_used,
        queue_regs_cmpl.set_index,
        queue_regs_cmpl.status,
        queue_regs_cmpl.job_id
      };
      comp_hi_word = {
        queue_regs_cmpl.pages_done,
        6'd0,
        queue_regs_cmpl.valley_valid,
        queue_regs_cmpl.bisect_found,
        queue_regs_cmpl.bisect_level
      };
    end
  end

  always_comb begin
    core_mapped    = 1'b1;
    core_writable  = 1'b0;
    core_read_data = '0;
    case (core_word)
      WordId:          core_read_data = IdValue;
      WordVersion:     core_read_data = VersionValue;
      WordCmd:         core_writable = 1'b1;
      WordStatus:      core_read_data = status_word;
      WordIrqStatus: begin
        core_read_data = ApbDataBits'(irq_status_q);
        core_writable  = 1'b1;
      end
      WordIrqMask: begin
        core_read_data = ApbDataBits'(irq_mask_q);
        core_writable  = 1'b1;
      end
      WordWatchdog: begin
        core_read_data = watchdog_q;
        core_writable  = 1'b1;
      end
      WordCompLo:      core_read_data = comp_lo_word;
      WordCompHi:      core_read_data = comp_hi_word;
      WordCntPages:    core_read_data = counter_q[CntPages];
      WordCntReads:    core_read_data = counter_q[CntReads];
      WordCntStray:    core_read_data = counter_q[CntStray];
      WordCntDoutHold: core_read_data = counter_q[CntDoutHold];
      WordCntStall:    core_read_data = counter_q[CntStall];
      WordLlrValley: begin
        core_read_data = {23'd0, llr_regs_result.valid, llr_regs_result.valley};
      end
      WordLlrSoft0: begin
        core_read_data = {
          llr_regs_result.soft_level[3],
          llr_regs_result.soft_level[2],
          llr_regs_result.soft_level[1],
          llr_regs_result.soft_level[0]
        };
      end
      WordLlrSoft1: begin
        core_read_data = {
          8'd0,
          llr_regs_result.soft_level[6],
          llr_regs_result.soft_level[5],
          llr_regs_result.soft_level[4]
        };
      end
      WordLlrFlags: begin
        core_read_data = {16'd0, llr_regs_result.zero_b, llr_regs_result.zero_a};
      end
      default: begin
        if (core_word[CoreWordBits-1-:2] == LlrWordGroup) begin
          core_read_data = {16'd0, llr_regs_result.llr[core_word[2:0]]};
        end else begin
          core_mapped = 1'b0;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Access classification
  // ---------------------------------------------------------------------------
  logic                              start;
  logic                              mapped;
  logic                              writable;
  logic                              strobes_full;
  logic                              cmd_multiple;
  logic                              tables_locked;
  logic                              push_refused;
  logic                              access_error;
  logic                              write_commit;
  logic                              register_write;
  logic                              register_read;
  logic                              read_table;
  logic                              read_hist;
  logic            [ApbDataBits-1:0] desc_read_data;
  logic            [ApbDataBits-1:0] register_read_data;
  logic            [ApbDataBits-1:0] table_mask;
  table_write_t                      table_request;
  hist_host_addr_t                   hist_addr;

  assign start = apb_psel && (apb_state_q == ApbIdle);

  assign mapped = aligned && ((region_core && core_mapped) || region_above || desc_hit
                              || table_hit || region_hist);
  assign writable = (region_core && core_writable) || desc_hit || table_hit;
  assign strobes_full = (apb_pstrb == '1);
  assign cmd_multiple = ((apb_pwdata & (apb_pwdata - 1'b1)) != '0);
  assign tables_locked = queue_regs_job_active || (queue_regs_desc_count != '0)
                         || seq_regs_restore_pending;
  assign push_refused = aligned && cmd_hit && apb_pwrite && strobes_full && !cmd_multiple
                        && apb_pwdata[CmdPush] && queue_regs_full;

  assign access_error = !mapped || (apb_pwrite && (!strobes_full || !writable
                                                   || (table_hit && tables_locked)
                                                   || (cmd_hit && cmd_multiple)
                                                   || push_refused));

  assign write_commit = start && apb_pwrite && !access_error;

  // Writes to the descriptor words, WATCHDOG, IRQ_MASK and IRQ_STATUS can only fail on
  // alignment or strobes, so their enables skip the full error decode.
  assign register_write = start && apb_pwrite && aligned && strobes_full;
  assign register_read = !apb_pwrite && aligned && (region_core || desc_hit);
  assign read_table = !apb_pwrite && !access_error && table_hit;
  assign read_hist = !apb_pwrite && !access_error && (region_hist || region_above);

  always_comb begin
    desc_read_data = '0;
    for (int unsigned i = 0; i < DescWords; i++) begin
      if (desc_word == DescWordBits'(i)) begin
        desc_read_data = desc_q[i];
      end
    end
  end

  // The word is chosen by the low address bits alone, and the region decode only
  // gates the reply, which keeps the decode off the path into prdata_q.
  assign register_read_data = apb_paddr[DescRegionBit] ? desc_read_data : core_read_data;

  // Table request, one word of one entry
  always_comb begin
    table_request      = '0;
    table_request.data = apb_pwdata;
    table_mask         = TemplateMask;
    if (region_level) begin
      table_request.table_sel = TableLevel;
      table_request.index = TemplateIndexBits'(apb_paddr[LevelSpanBits-1:LevelIndexLsb]);
      table_request.word = apb_paddr[LevelWordBit];
      table_mask = apb_paddr[LevelWordBit] ? LevelWord1Mask : LevelWord0Mask;
    end else if (region_mode) begin
      table_request.table_sel = TableMode;
      table_request.index = TemplateIndexBits'(apb_paddr[ModeSpanBits-1:WordAddrLsb]);
      table_mask = ModeMask;
    end else begin
      table_request.table_sel = TableTemplate;
      table_request.index = apb_paddr[TemplateSpanBits-1:WordAddrLsb];
    end
    table_request.data = apb_pwdata & table_mask;
  end

  // Bin or above-range count of one context of one set
  always_comb begin
    if (region_above) begin
      hist_addr.set_index = apb_paddr[AboveSetBit];
      hist_addr.context_b = apb_paddr[AboveContextBit];
      hist_addr.bin       = BinAddrBits'(AboveBin);
    end else begin
      hist_addr.set_index = apb_paddr[HistSetBit];
      hist_addr.context_b = apb_paddr[HistContextBit];
      hist_addr.bin       = BinAddrBits'(apb_paddr[HistContextBit-1:WordAddrLsb]);
    end
  end

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  // An access is decoded and takes effect on the edge that ends its SETUP
  // cycle, so the reply comes from flops and the queue has counted a push
  // before the next SETUP can test queue_regs_full.
  always_comb begin
    apb_state_d = apb_state_q;
    case (apb_state_q)
      ApbIdle: begin
        if (start) begin
          if (read_table) begin
            apb_state_d = ApbTableWait;
          end else if (read_hist) begin
            apb_state_d = ApbHistRequest;
          end else begin
            apb_state_d = ApbReply;
          end
        end
      end
      ApbReply: begin
        if (apb_psel && apb_penable) begin
          apb_state_d = ApbIdle;
        end
      end
      ApbTableWait: begin
        if (seq_regs_table_read_data_valid) begin
          apb_state_d = ApbReply;
        end
      end
      ApbHistRequest: begin
        if (hist_regs_read_ready) begin
          apb_state_d = ApbHistWait;
        end
      end
      ApbHistWait: begin
        if (hist_regs_read_data_valid) begin
          apb_state_d = ApbReply;
        end
      end
      default: apb_state_d = ApbIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state_q <= ApbIdle;
      pready_q    <= 1'b0;
    end else begin
      apb_state_q <= apb_state_d;
      pready_q    <= (apb_state_d == ApbReply);
    end
  end

  // Reply data and error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q        <= '0;
      prdata_enable_q <= 1'b0;
      pslverr_q       <= 1'b0;
      table_mask_q    <= '0;
    end else begin
      if (start) begin
        prdata_q        <= register_read_data;
        prdata_enable_q <= register_read;
        pslverr_q       <= access_error;
        table_mask_q    <= table_mask;
      end else if ((apb_state_q == ApbTableWait) && seq_regs_table_read_data_valid) begin
        prdata_q        <= seq_regs_table_read_data & table_mask_q;
        prdata_enable_q <= 1'b1;
      end else if ((apb_state_q == ApbHistWait) && hist_regs_read_data_valid) begin
        prdata_q        <= hist_regs_read_data;
        prdata_enable_q <= 1'b1;
      end
    end
  end

  assign apb_pready  = pready_q;
  assign apb_pslverr = pready_q && pslverr_q;
  assign apb_prdata  = prdata_enable_q ? prdata_q : '0;

  // ---------------------------------------------------------------------------
  // Requests to the sequencer and the histogram RAM
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_write_valid_q <= 1'b0;
      table_read_valid_q  <= 1'b0;
      table_request_q     <= '0;
    end else begin
      table_write_valid_q <= write_commit && table_hit;
      table_read_valid_q  <= start && read_table;
      if (start && table_hit) begin
        table_request_q <= table_request;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_read_valid_q <= 1'b0;
      hist_read_addr_q  <= '0;
    end else begin
      if (start && read_hist) begin
        hist_read_valid_q <= 1'b1;
        hist_read_addr_q  <= hist_addr;
      end else if (hist_regs_read_ready) begin
        hist_read_valid_q <= 1'b0;
      end
    end
  end

  assign regs_seq_table_write_valid = table_write_valid_q;
  assign regs_seq_table_write       = table_request_q;
  assign regs_seq_table_read_valid  = table_read_valid_q;
  assign regs_seq_table_read        = table_request_q;
  assign regs_hist_read_valid       = hist_read_valid_q;
  assign regs_hist_read_addr        = hist_read_addr_q;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic cmd_commit;
  logic clear_counters;

  assign cmd_commit     = write_commit && cmd_hit;
  assign clear_counters = cmd_commit && apb_pwdata[CmdClearCounters];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q    <= 1'b0;
      pop_q     <= 1'b0;
      resume_q  <= 1'b0;
      abort_q   <= 1'b0;
      release_q <= '0;
      discard_q <= 1'b0;
    end else begin
      push_q       <= cmd_commit && apb_pwdata[CmdPush];
      pop_q        <= cmd_commit && apb_pwdata[CmdPop];
      resume_q     <= cmd_commit && apb_pwdata[CmdResume];
      abort_q      <= cmd_commit && apb_pwdata[CmdAbort];
      release_q[0] <= cmd_commit && apb_pwdata[CmdReleaseSet0];
      release_q[1] <= cmd_commit && apb_pwdata[CmdReleaseSet1];
      discard_q    <= cmd_commit && apb_pwdata[CmdDiscardRestore] && !queue_regs_job_active;
    end
  end

  assign regs_queue_push   = push_q;
  assign regs_queue_pop    = pop_q;
  assign regs_queue_resume = resume_q;
  assign regs_engine_abort = abort_q;
  assign regs_hist_release = release_q;
  assign regs_seq_restore_discard = discard_q;

  // ---------------------------------------------------------------------------
  // Descriptor staging and watchdog
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DescWords; i++) begin
        if (register_write && desc_hit && (desc_word == DescWordBits'(i))) begin
          desc_q[i] <= apb_pwdata & DescMask[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= '0;
    end else begin
      if (register_write && region_core && (core_word == WordWatchdog)) begin
        watchdog_q <= apb_pwdata;
      end
    end
  end

  assign regs_seq_watchdog = watchdog_q;

  always_comb begin
    regs_queue_desc                      = '0;
    regs_queue_desc.job_id               = desc_q[0][15:0];
    regs_queue_desc.target               = desc_q[0][17:16];
    regs_queue_desc.mode                 = cell_mode_e'(desc_q[0][19:18]);
    regs_queue_desc.level_index          = desc_q[0][23:20];
    regs_queue_desc.order                = order_e'(desc_q[0][25:24]);
    regs_queue_desc.capture.window       = desc_q[0][26];
    regs_queue_desc.capture.read_records = desc_q[0][27];
    regs_queue_desc.capture.hist_dump    = desc_q[0][28];
    regs_queue_desc.capture.classify     = desc_q[0][29];
    regs_queue_desc.capture.llr          = desc_q[0][30];
    regs_queue_desc.capture.hold         = desc_q[0][31];
    regs_queue_desc.row                  = desc_q[1][23:0];
    regs_queue_desc.start_offset         = $signed(desc_q[1][31:24]);
    regs_queue_desc.column               = desc_q[2][15:0];
    regs_queue_desc.page_count           = desc_q[2][31:16];
    regs_queue_desc.row_stride           = desc_q[3][23:0];
    regs_queue_desc.step                 = desc_q[3][31:24];
    regs_queue_desc.page_beats           = desc_q[4][11:0];
    regs_queue_desc.level_count          = desc_q[4][20:12];
    regs_queue_desc.repeat_count         = desc_q[4][25:21];
    regs_queue_desc.valley_width         = desc_q[4][27:26];
    regs_queue_desc.window_start         = desc_q[5][11:0];
    regs_queue_desc.soft_step            = desc_q[5][19:12];
    regs_queue_desc.bisect_target        = desc_q[6][17:0];
    regs_queue_desc.result_base          = {desc_q[8][15:0], desc_q[7]};
    regs_queue_desc.ref_base             = {desc_q[10][15:0], desc_q[9]};
    regs_queue_desc.ref_stride           = desc_q[11];
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [IrqCount-1:0] irq_event;
  logic [IrqCount-1:0] irq_clear;

  always_comb begin
    irq_event                = '0;
    irq_event[IrqCompletion] = queue_regs_cmpl_posted;
    irq_event[IrqOverflow]   = start && push_refused;
    irq_event[IrqHalted]     = queue_regs_halted && !halted_seen_q;
    irq_event[IrqSaturation] = hist_regs_saturated;
    irq_event[IrqStray]      = dlt_regs_stray_beat;
  end

  assign irq_clear = (register_write && region_core && (core_word == WordIrqStatus))
                     ? apb_pwdata[IrqCount-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_mask_d = (register_write && region_core && (core_word == WordIrqMask))
                      ? apb_pwdata[IrqCount-1:0] : irq_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q  <= '0;
      irq_mask_q    <= '0;
      irq_q         <= 1'b0;
      halted_seen_q <= 1'b0;
    end else begin
      irq_status_q  <= irq_status_d;
      irq_mask_q    <= irq_mask_d;
      irq_q         <= |(irq_status_d & irq_mask_d);
      halted_seen_q <= queue_regs_halted;
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  logic [CounterCount-1:0] counter_event;

  always_comb begin
    counter_event              = '0;
    counter_event[CntPages]    = sweep_regs_page_done;
    counter_event[CntReads]    = dlt_regs_read_done;
    counter_event[CntStray]    = dlt_regs_stray_beat;
    counter_event[CntDoutHold] = seq_regs_dout_hold;
    counter_event[CntStall]    = dlt_regs_stall;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int unsigned i = 0; i < CounterCount; i++) begin
        if (clear_counters) begin
          counter_q[i] <= '0;
        end else if (counter_event[i]) begin
          counter_q[i] <= counter_q[i] + 1'b1;
        end
      end
    end
  end

endmodule
