// =============================================================================
// ryg_rrs_regs.sv
// APB registers, tables, counters and interrupts of the sequencer
// =============================================================================

module ryg_rrs_regs
  import ryg_pkg::ApbAddrBits;
  import ryg_pkg::ApbDataBits;
  import ryg_pkg::LevelBits;
  import ryg_pkg::LevelEntries;
  import ryg_pkg::ModeCount;
  import ryg_pkg::TemplateDepth;
  import ryg_pkg::TemplateIndexBits;
  import ryg_pkg::LlrBits;
  import ryg_pkg::SoftStepBits;
  import ryg_pkg::cell_mode_e;
  import ryg_pkg::encoding_e;
  import ryg_pkg::level_entry_t;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                   apb_psel,
    // Every transfer is answered in the cycle after its select, which is the
    // access cycle of a compliant master
    // verilator lint_off UNUSEDSIGNAL
    input  logic                   apb_penable,
    // verilator lint_on UNUSEDSIGNAL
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

    // Configuration and tables
    output rrs_cfg_t                                          regs_cfg,
    output level_entry_t    [ LevelEntries-1:0]               regs_level_table,
    output rrs_mode_entry_t [    ModeCount-1:0]               regs_mode_table,
    output rrs_page_type_t  [PageTypeCount-1:0]               regs_page_types,
    output logic            [   GroupCount-1:0][StepBits-1:0] regs_history,
    output rrs_llr_cfg_t    [LlrTableCount-1:0]               regs_llr_cfg,
    output rrs_llr_scaled_t [LlrTableCount-1:0]               regs_llr_scaled,
    output logic                                              regs_sched_abort,
    output logic                                              regs_sched_restore,

    // Level tables read by the level unit
    input  logic [ GroupBits-1:0]                levels_regs_group,
    input  logic [  StepBits-1:0]                levels_regs_step,
    output logic [ModeLevels-1:0][LevelBits-1:0] regs_levels_tracked,
    output logic [ModeLevels-1:0][LevelBits-1:0] regs_levels_retry,

    // Template table read by the command walker
    input  logic [TemplateIndexBits-1:0] cmd_regs_tpl_index,
    output logic [                 15:0] regs_cmd_tpl_entry,

    // History update
    input logic                 sched_regs_history_write,
    input logic [GroupBits-1:0] sched_regs_history_group,
    input logic [ StepBits-1:0] sched_regs_history_step,

    // Status and events
    input rrs_status_t sched_regs_status,
    input rrs_events_t intake_regs_events,
    input rrs_events_t sched_regs_events,
    input rrs_events_t data_regs_events
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned WordLsb = 2;
  localparam int unsigned IndexMsb = 10;
  localparam int unsigned CoreWordBits = 5;
  localparam int unsigned LevelWordBit = 2;
  localparam int unsigned LevelIndexLsb = 3;
  localparam int unsigned LevelIndexBits = 5;
  localparam int unsigned LlrRegionBits = 3;
  localparam int unsigned LlrTableLsb = WordLsb + LlrRegionBits;
  localparam int unsigned SlotBits = 4;
  localparam int unsigned RowLsb = WordLsb + SlotBits;

  localparam int unsigned CoreSpan = 7;
  localparam int unsigned LlrCfgSpan = 4;
  localparam int unsigned LlrTableSpan = 7;
  localparam int unsigned HistorySpan = 6;
  localparam int unsigned PageTypeSpan = 6;
  localparam int unsigned LevelSpan = 8;
  localparam int unsigned ModeSpan = 4;
  localparam int unsigned TemplateSpan = 9;
  localparam int unsigned TrackedSpan = 10;
  localparam int unsigned RetrySpan = 11;

  localparam logic [ApbAddrBits-1:0] LlrCfgBase = 16'h0080;
  localparam logic [ApbAddrBits-1:0] LlrTableBase = 16'h0100;
  localparam logic [ApbAddrBits-1:0] HistoryBase = 16'h0180;
  localparam logic [ApbAddrBits-1:0] PageTypeBase = 16'h01C0;
  localparam logic [ApbAddrBits-1:0] LevelBase = 16'h0400;
  localparam logic [ApbAddrBits-1:0] ModeBase = 16'h0500;
  localparam logic [ApbAddrBits-1:0] TemplateBase = 16'h0800;
  localparam logic [ApbAddrBits-1:0] TrackedBase = 16'h1000;
  localparam logic [ApbAddrBits-1:0] RetryBase = 16'h2000;

  localparam logic [CoreWordBits-1:0] WordId = 5'd0;
  localparam logic [CoreWordBits-1:0] WordVersion = 5'd1;
  localparam logic [CoreWordBits-1:0] WordCmd = 5'd2;
  localparam logic [CoreWordBits-1:0] WordStatus = 5'd3;
  localparam logic [CoreWordBits-1:0] WordTags = 5'd4;
  localparam logic [CoreWordBits-1:0] WordIrqStatus = 5'd5;
  localparam logic [CoreWordBits-1:0] WordIrqMask = 5'd6;
  localparam logic [CoreWordBits-1:0] WordCfg = 5'd7;
  localparam logic [CoreWordBits-1:0] WordWatchdog = 5'd8;
  localparam logic [CoreWordBits-1:0] WordPollDelay = 5'd9;
  localparam logic [CoreWordBits-1:0] WordPollInterval = 5'd10;
  localparam logic [CoreWordBits-1:0] WordPollLimit = 5'd11;
  localparam logic [CoreWordBits-1:0] WordVerdictTimeout = 5'd12;
  localparam logic [CoreWordBits-1:0] WordStatusBits = 5'd13;
  localparam logic [CoreWordBits-1:0] WordHardLlr = 5'd14;
  localparam logic [CoreWordBits-1:0] WordCounterFirst = 5'd16;

  localparam logic [ApbDataBits-1:0] IdValue = 32'h5259_5253;
  localparam logic [ApbDataBits-1:0] VersionValue = 32'h0001_0000;

  localparam rrs_cfg_t CfgReset = '{ready_mask: 8'h40, fail_mask: 8'h01, default: '0};

  // CMD bits
  localparam int unsigned CmdBits = 3;
  localparam int unsigned CmdAbort = 0;
  localparam int unsigned CmdRestore = 1;
  localparam int unsigned CmdClearCounters = 2;

  // Interrupt causes
  localparam int unsigned IrqCount = 7;
  localparam int unsigned IrqAbortDone = 0;
  localparam int unsigned IrqRestoreDone = 1;
  localparam int unsigned IrqPhyError = 2;
  localparam int unsigned IrqDieTimeout = 3;
  localparam int unsigned IrqVerdictTimeout = 4;
  localparam int unsigned IrqStray = 5;
  localparam int unsigned IrqStrayBeat = 6;

  // Event counters
  localparam int unsigned CounterCount = 9;
  localparam int unsigned CntAccepted = 0;
  localparam int unsigned CntCompleted = 1;
  localparam int unsigned CntArrayReads = 2;
  localparam int unsigned CntPolls = 3;
  localparam int unsigned CntRetries = 4;
  localparam int unsigned CntSoft = 5;
  localparam int unsigned CntDeliveries = 6;
  localparam int unsigned CntStrayVerdicts = 7;
  localparam int unsigned CntStrayBeats = 8;

  typedef enum logic [3:0] {
    RegionNone,
    RegionCore,
    RegionLlrCfg,
    RegionLlrTable,
    RegionHistory,
    RegionPageType,
    RegionLevel,
    RegionMode,
    RegionTemplate,
    RegionTracked,
    RegionRetry
  } region_e;

  typedef struct packed {
    logic                   busy;
    logic [3:0]             reserved_30_27;
    logic                   restore_failed;
    logic                   restoring;
    logic                   aborting;
    logic [1:0]             reserved_23_22;
    logic [BufferCount-1:0] buffers;
    logic [CreditBits-1:0]  credits;
    logic [DieCount-1:0]    unknown;
    logic [DieCount-1:0]    owned;
    logic [CtxCount-1:0]    running;
  } status_word_t;

  function automatic logic in_region(input logic [ApbAddrBits-1:0] addr,
                                     input logic [ApbAddrBits-1:0] base, input int unsigned span);
    return (addr >> span) == (base >> span);
  endfunction

  function automatic logic core_word_mapped(input logic [CoreWordBits-1:0] word);
    return (word <= WordHardLlr)
        || ((word >= WordCounterFirst) && (word < WordCounterFirst + CoreWordBits'(CounterCount)));
  endfunction

  function automatic logic core_word_writable(input logic [CoreWordBits-1:0] word);
    return (word == WordCmd) || ((word >= WordIrqStatus) && (word <= WordHardLlr));
  endfunction

  // A level slot of 15 in a group or step row is unmapped
  function automatic region_e decode_region(input logic [ApbAddrBits-1:0] addr);
    logic slot_mapped;
    slot_mapped = (addr[RowLsb-1:WordLsb] != '1);
    if (addr >> CoreSpan == '0) begin
      return core_word_mapped(addr[CoreSpan-1:WordLsb]) ? RegionCore : RegionNone;
    end else if (in_region(addr, LlrCfgBase, LlrCfgSpan)) begin
      return RegionLlrCfg;
    end else if (in_region(addr, LlrTableBase, LlrTableSpan)) begin
      return RegionLlrTable;
    end else if (in_region(addr, HistoryBase, HistorySpan)) begin
      return RegionHistory;
    end else if (in_region(addr, PageTypeBase, PageTypeSpan)) begin
      return RegionPageType;
    end else if (in_region(addr, LevelBase, LevelSpan)) begin
      return (addr[LevelSpan-1:LevelIndexLsb] < LevelIndexBits'(LevelEntries))
             ? RegionLevel : RegionNone;
    end else if (in_region(addr, ModeBase, ModeSpan)) begin
      return RegionMode;
    end else if (in_region(addr, TemplateBase, TemplateSpan)) begin
      return RegionTemplate;
    end else if (in_region(addr, TrackedBase, TrackedSpan)) begin
      return slot_mapped ? RegionTracked : RegionNone;
    end else if (in_region(addr, RetryBase, RetrySpan)) begin
      return slot_mapped ? RegionRetry : RegionNone;
    end
    return RegionNone;
  endfunction

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic                                                                pready_q;
  logic                                                                pslverr_q;
  logic            [  ApbDataBits-1:0]                                 prdata_q;
  logic                                                                write_pending_q;
  region_e                                                             write_region_q;
  logic            [ IndexMsb:WordLsb]                                 write_addr_q;
  logic            [  ApbDataBits-1:0]                                 write_data_q;

  rrs_cfg_t                                                            cfg_q;
  logic            [     IrqCount-1:0]                                 irq_status_q;
  logic            [     IrqCount-1:0]                                 irq_mask_q;
  logic                                                                irq_q;
  logic            [ CounterCount-1:0][CounterBits-1:0]                counter_q;
  logic                                                                abort_q;
  logic                                                                restore_q;

  rrs_llr_cfg_t    [LlrTableCount-1:0]                                 llr_cfg_q;
  logic            [LlrTableCount-1:0][RegionCount-1:0][  LlrBits-1:0] llr_table_q;
  rrs_llr_scaled_t [LlrTableCount-1:0]                                 llr_scaled_q;
  logic            [   GroupCount-1:0][   StepBits-1:0]                history_q;
  rrs_page_type_t  [PageTypeCount-1:0]                                 page_type_q;
  level_entry_t    [ LevelEntries-1:0]                                 level_q;
  rrs_mode_entry_t [    ModeCount-1:0]                                 mode_q;
  logic            [TemplateDepth-1:0][           15:0]                template_q;
  logic            [   GroupCount-1:0][ ModeLevels-1:0][LevelBits-1:0] tracked_q;
  logic            [RetryStepsMax-1:0][ ModeLevels-1:0][LevelBits-1:0] retry_q;
  logic            [   ModeLevels-1:0][  LevelBits-1:0]                tracked_read_q;
  logic            [   ModeLevels-1:0][  LevelBits-1:0]                retry_read_q;

  // ---------------------------------------------------------------------------
  // Access decode, in the setup cycle
  // ---------------------------------------------------------------------------
  logic                                                                start;
  region_e                                                             region;
  logic            [ CoreWordBits-1:0]                                 core_word;
  logic                                                                aligned;
  logic                                                                mapped;
  logic                                                                writable;
  logic                                                                locked;
  logic                                                                cmd_hit;
  logic            [      CmdBits-1:0]                                 cmd_bits;
  logic                                                                cmd_invalid;
  logic                                                                cmd_restore;
  logic                                                                busy;
  logic                                                                lock_busy;
  logic                                                                access_error;

  // A transfer whose setup cycle fell in reset starts on its access cycle and
  // gets one wait state, so the master never waits for a reply that is lost.
  assign start = apb_psel && !pready_q;

  assign region = decode_region(apb_paddr);
  assign core_word = apb_paddr[CoreSpan-1:WordLsb];
  assign aligned = (apb_paddr[WordLsb-1:0] == '0);
  assign mapped = aligned && (region != RegionNone);
  assign writable = (region != RegionCore) || core_word_writable(core_word);
  assign locked = (region == RegionPageType) || (region == RegionLevel) || (region == RegionMode)
      || (region == RegionTemplate) || ((region == RegionCore) && (core_word == WordCfg));
  assign cmd_hit = (region == RegionCore) && (core_word == WordCmd);
  assign cmd_bits = apb_pwdata[CmdBits-1:0];
  assign cmd_invalid = !$onehot(cmd_bits) || (apb_pwdata[ApbDataBits-1:CmdBits] != '0);
  assign cmd_restore = apb_pwdata[CmdRestore];

  assign busy = (sched_regs_status.contexts_active != '0) || sched_regs_status.aborting
                || sched_regs_status.restore_busy;

  // The command pulses count as busy, because the scheduler shows their state
  // only from the cycle after the pulse.
  assign lock_busy = busy || abort_q || restore_q;

  assign access_error = !mapped || (apb_pwrite && ((apb_pstrb != '1) || !writable
                                                   || (locked && lock_busy)
                                                   || (cmd_hit && (cmd_invalid
                                                                   || (cmd_restore && lock_busy)))));

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  status_word_t                   status_word;
  logic         [ApbDataBits-1:0] core_read_data;
  logic         [ApbDataBits-1:0] read_data;
  level_entry_t                   level_read;
  logic         [  LevelBits-1:0] tracked_read;
  logic         [  LevelBits-1:0] retry_read;

  always_comb begin
    status_word                = '0;
    status_word.running        = sched_regs_status.contexts_active;
    status_word.owned          = sched_regs_status.dies_owned;
    status_word.unknown        = sched_regs_status.dies_unknown;
    status_word.credits        = sched_regs_status.credits;
    status_word.buffers        = sched_regs_status.buffers_taken;
    status_word.aborting       = sched_regs_status.aborting;
    status_word.restoring      = sched_regs_status.restore_busy;
    status_word.restore_failed = sched_regs_status.restore_failed;
    status_word.busy           = busy;
  end

  always_comb begin
    core_read_data = '0;
    case (core_word)
      WordId:             core_read_data = IdValue;
      WordVersion:        core_read_data = VersionValue;
      WordStatus:         core_read_data = status_word;
      WordTags:           core_read_data = ApbDataBits'(sched_regs_status.tags_reserved);
      WordIrqStatus:      core_read_data = ApbDataBits'(irq_status_q);
      WordIrqMask:        core_read_data = ApbDataBits'(irq_mask_q);
      WordCfg: begin
        core_read_data[1:0]   = cfg_q.die_last;
        core_read_data[4]     = cfg_q.history_enable;
        core_read_data[13:8]  = cfg_q.retry_steps;
        core_read_data[19:16] = cfg_q.restore_modes;
        core_read_data[30:24] = cfg_q.poll_start;
      end
      WordWatchdog:       core_read_data = ApbDataBits'(cfg_q.watchdog);
      WordPollDelay:      core_read_data = ApbDataBits'(cfg_q.poll_delay);
      WordPollInterval:   core_read_data = ApbDataBits'(cfg_q.poll_interval);
      WordPollLimit:      core_read_data = ApbDataBits'(cfg_q.poll_limit);
      WordVerdictTimeout: core_read_data = ApbDataBits'(cfg_q.verdict_timeout);
      WordStatusBits:     core_read_data = {16'd0, cfg_q.fail_mask, cfg_q.ready_mask};
      WordHardLlr:        core_read_data = ApbDataBits'(cfg_q.hard_llr);
      default: begin
        for (int unsigned i = 0; i < CounterCount; i++) begin
          if (core_word == WordCounterFirst + CoreWordBits'(i)) begin
            core_read_data = counter_q[i];
          end
        end
      end
    endcase
  end

  // Entries past the end of a table are unmapped, and the reads below stay
  // inside the arrays for them
  always_comb begin
    level_read = '0;
    for (int unsigned i = 0; i < LevelEntries; i++) begin
      if (apb_paddr[LevelSpan-1:LevelIndexLsb] == LevelIndexBits'(i)) begin
        level_read = level_q[i];
      end
    end
  end

  always_comb begin
    tracked_read = '0;
    retry_read   = '0;
    for (int unsigned l = 0; l < ModeLevels; l++) begin
      if (apb_paddr[RowLsb-1:WordLsb] == SlotBits'(l)) begin
        tracked_read = tracked_q[apb_paddr[TrackedSpan-1:RowLsb]][l];
        retry_read   = retry_q[apb_paddr[RetrySpan-1:RowLsb]][l];
      end
    end
  end

  always_comb begin
    read_data = '0;
    case (region)
      RegionCore: read_data = core_read_data;
      RegionLlrCfg: begin
        read_data = ApbDataBits'(llr_cfg_q[apb_paddr[LlrCfgSpan-1:WordLsb]]);
      end
      RegionLlrTable: begin
        read_data = ApbDataBits'(
            llr_table_q[apb_paddr[LlrTableSpan-1:LlrTableLsb]][apb_paddr[LlrTableLsb-1:WordLsb]]);
      end
      RegionHistory: read_data = ApbDataBits'(history_q[apb_paddr[HistorySpan-1:WordLsb]]);
      RegionPageType: begin
        read_data[1:0]   = page_type_q[apb_paddr[PageTypeSpan-1:WordLsb]].mode;
        read_data[30:16] = page_type_q[apb_paddr[PageTypeSpan-1:WordLsb]].level_mask;
      end
      RegionLevel: begin
        if (apb_paddr[LevelWordBit]) begin
          read_data[7:0]   = level_read.const_bits;
          read_data[15:8]  = level_read.min_offset;
          read_data[23:16] = level_read.max_offset;
        end else begin
          read_data[6:0]   = level_read.change_start;
          read_data[14:8]  = level_read.read_start;
          read_data[17:16] = level_read.encoding;
          read_data[23:20] = level_read.field_width;
          read_data[26:24] = level_read.bit_pos;
          read_data[31]    = level_read.polarity;
        end
      end
      RegionMode: begin
        read_data[6:0]  = mode_q[apb_paddr[ModeSpan-1:WordLsb]].read_start;
        read_data[14:8] = mode_q[apb_paddr[ModeSpan-1:WordLsb]].dout_start;
      end
      RegionTemplate: read_data = ApbDataBits'(template_q[apb_paddr[TemplateSpan-1:WordLsb]]);
      RegionTracked: begin
        read_data = ApbDataBits'(tracked_read);
      end
      RegionRetry: begin
        read_data = ApbDataBits'(retry_read);
      end
      default: read_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB reply
  // ---------------------------------------------------------------------------
  // The reply comes from flops in the access cycle, and an accepted write is
  // held until the edge that ends the access.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q        <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
      write_pending_q <= 1'b0;
    end else begin
      pready_q        <= start;
      write_pending_q <= start && apb_pwrite && !access_error;
      if (start) begin
        pslverr_q <= access_error;
        prdata_q  <= (apb_pwrite || access_error) ? '0 : read_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_region_q <= RegionNone;
      write_addr_q   <= '0;
      write_data_q   <= '0;
    end else begin
      if (start && apb_pwrite) begin
        write_region_q <= region;
        write_addr_q   <= apb_paddr[IndexMsb:WordLsb];
        write_data_q   <= apb_pwdata;
      end
    end
  end

  assign apb_pready  = pready_q;
  assign apb_pslverr = pready_q && pslverr_q;
  assign apb_prdata  = prdata_q;

  // ---------------------------------------------------------------------------
  // Write enables, in the access cycle
  // ---------------------------------------------------------------------------
  logic                      write_core;
  logic [  CoreWordBits-1:0] write_core_word;
  logic [LevelIndexBits-1:0] write_level_index;
  logic [      SlotBits-1:0] write_slot;
  logic [     GroupBits-1:0] write_group;
  logic [      StepBits-1:0] write_step;
  logic [  LlrTableBits-1:0] write_llr_table;
  logic [ LlrRegionBits-1:0] write_llr_region;
  logic [  LlrTableBits-1:0] write_llr_cfg_table;
  logic [  PageTypeBits-1:0] write_entry;
  logic                      write_cmd;

  assign write_core = write_pending_q && (write_region_q == RegionCore);
  assign write_core_word = write_addr_q[CoreSpan-1:WordLsb];
  assign write_level_index = write_addr_q[LevelSpan-1:LevelIndexLsb];
  assign write_slot = write_addr_q[RowLsb-1:WordLsb];
  assign write_group = write_addr_q[TrackedSpan-1:RowLsb];
  assign write_step = write_addr_q[RetrySpan-1:RowLsb];
  assign write_llr_table = write_addr_q[LlrTableSpan-1:LlrTableLsb];
  assign write_llr_region = write_addr_q[LlrTableLsb-1:WordLsb];
  assign write_llr_cfg_table = write_addr_q[LlrCfgSpan-1:WordLsb];
  assign write_entry = write_addr_q[HistorySpan-1:WordLsb];
  assign write_cmd = write_core && (write_core_word == WordCmd);

  logic write_llr_cfg;
  logic write_llr_value;
  logic write_history;
  logic write_page_type;
  logic write_level;
  logic write_mode;
  logic write_template;
  logic write_tracked;
  logic write_retry;

  assign write_llr_cfg   = write_pending_q && (write_region_q == RegionLlrCfg);
  assign write_llr_value = write_pending_q && (write_region_q == RegionLlrTable);
  assign write_history   = write_pending_q && (write_region_q == RegionHistory);
  assign write_page_type = write_pending_q && (write_region_q == RegionPageType);
  assign write_level     = write_pending_q && (write_region_q == RegionLevel);
  assign write_mode      = write_pending_q && (write_region_q == RegionMode);
  assign write_template  = write_pending_q && (write_region_q == RegionTemplate);
  assign write_tracked   = write_pending_q && (write_region_q == RegionTracked);
  assign write_retry     = write_pending_q && (write_region_q == RegionRetry);

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic clear_counters;

  assign clear_counters = write_cmd && write_data_q[CmdClearCounters];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q   <= 1'b0;
      restore_q <= 1'b0;
    end else begin
      abort_q   <= write_cmd && write_data_q[CmdAbort];
      restore_q <= write_cmd && write_data_q[CmdRestore];
    end
  end

  assign regs_sched_abort   = abort_q;
  assign regs_sched_restore = restore_q;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CfgReset;
    end else begin
      if (write_core) begin
        case (write_core_word)
          WordCfg: begin
            cfg_q.die_last       <= write_data_q[1:0];
            cfg_q.history_enable <= write_data_q[4];
            cfg_q.retry_steps    <= write_data_q[13:8];
            cfg_q.restore_modes  <= write_data_q[19:16];
            cfg_q.poll_start     <= write_data_q[30:24];
          end
          WordWatchdog:       cfg_q.watchdog <= write_data_q[TimerBits-1:0];
          WordPollDelay:      cfg_q.poll_delay <= write_data_q[TimerBits-1:0];
          WordPollInterval:   cfg_q.poll_interval <= write_data_q[TimerBits-1:0];
          WordPollLimit:      cfg_q.poll_limit <= write_data_q[TimerBits-1:0];
          WordVerdictTimeout: cfg_q.verdict_timeout <= write_data_q[VerdictTimerBits-1:0];
          WordStatusBits: begin
            cfg_q.ready_mask <= write_data_q[7:0];
            cfg_q.fail_mask  <= write_data_q[15:8];
          end
          WordHardLlr:        cfg_q.hard_llr <= write_data_q[ChanLlrBits-2:0];
          default:            ;
        endcase
      end
    end
  end

  assign regs_cfg = cfg_q;

  // ---------------------------------------------------------------------------
  // Command tables and page types
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      for (int unsigned i = 0; i < LevelEntries; i++) begin
        if (write_level && (write_level_index == LevelIndexBits'(i))) begin
          if (write_addr_q[LevelWordBit]) begin
            level_q[i].const_bits <= write_data_q[7:0];
            level_q[i].min_offset <= write_data_q[15:8];
            level_q[i].max_offset <= write_data_q[23:16];
          end else begin
            level_q[i].change_start <= write_data_q[6:0];
            level_q[i].read_start   <= write_data_q[14:8];
            level_q[i].encoding     <= encoding_e'(write_data_q[17:16]);
            level_q[i].field_width  <= write_data_q[23:20];
            level_q[i].bit_pos      <= write_data_q[26:24];
            level_q[i].polarity     <= write_data_q[31];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '0;
    end else begin
      for (int unsigned m = 0; m < ModeCount; m++) begin
        if (write_mode && (write_addr_q[ModeSpan-1:WordLsb] == 2'(m))) begin
          mode_q[m].read_start <= write_data_q[6:0];
          mode_q[m].dout_start <= write_data_q[14:8];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      template_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TemplateDepth; t++) begin
        if (write_template && (write_addr_q[TemplateSpan-1:WordLsb] == TemplateIndexBits'(t))) begin
          template_q[t] <= write_data_q[15:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_type_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PageTypeCount; p++) begin
        if (write_page_type && (write_entry == PageTypeBits'(p))) begin
          page_type_q[p].mode       <= cell_mode_e'(write_data_q[1:0]);
          page_type_q[p].level_mask <= write_data_q[30:16];
        end
      end
    end
  end

  assign regs_level_table   = level_q;
  assign regs_mode_table    = mode_q;
  assign regs_page_types    = page_type_q;
  assign regs_cmd_tpl_entry = template_q[cmd_regs_tpl_index];

  // ---------------------------------------------------------------------------
  // Tracked, retry and history tables
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= '0;
    end else begin
      for (int unsigned g = 0; g < GroupCount; g++) begin
        for (int unsigned l = 0; l < ModeLevels; l++) begin
          if (write_tracked && (write_group == GroupBits'(g)) && (write_slot == SlotBits'(l))) begin
            tracked_q[g][l] <= write_data_q[LevelBits-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_q <= '0;
    end else begin
      for (int unsigned s = 0; s < RetryStepsMax; s++) begin
        for (int unsigned l = 0; l < ModeLevels; l++) begin
          if (write_retry && (write_step == StepBits'(s)) && (write_slot == SlotBits'(l))) begin
            retry_q[s][l] <= write_data_q[LevelBits-1:0];
          end
        end
      end
    end
  end

  // A read in cycle t sees the tables before any write that ends in t
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_read_q <= '0;
      retry_read_q   <= '0;
    end else begin
      tracked_read_q <= tracked_q[levels_regs_group];
      retry_read_q   <= retry_q[levels_regs_step];
    end
  end

  assign regs_levels_tracked = tracked_read_q;
  assign regs_levels_retry   = retry_read_q;

  // The scheduler's update wins over an APB write to the same group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      for (int unsigned g = 0; g < GroupCount; g++) begin
        if (sched_regs_history_write && (sched_regs_history_group == GroupBits'(g))) begin
          history_q[g] <= sched_regs_history_step;
        end else if (write_history && (write_entry == GroupBits'(g))) begin
          history_q[g] <= write_data_q[StepBits-1:0];
        end
      end
    end
  end

  assign regs_history = history_q;

  // ---------------------------------------------------------------------------
  // LLR tables
  // ---------------------------------------------------------------------------
  logic                               llr_write;
  logic                               scale_start_q;
  logic            [LlrTableBits-1:0] scale_table_q;
  logic                               scale_done;
  logic            [LlrTableBits-1:0] scale_done_table;
  rrs_llr_scaled_t                    scale_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_cfg_q   <= '0;
      llr_table_q <= '0;
    end else begin
      for (int unsigned t = 0; t < LlrTableCount; t++) begin
        if (write_llr_cfg && (write_llr_cfg_table == LlrTableBits'(t))) begin
          llr_cfg_q[t].soft_step <= write_data_q[SoftStepBits-1:0];
          llr_cfg_q[t].scale     <= write_data_q[11:8];
        end
        for (int unsigned r = 0; r < RegionCount; r++) begin
          if (write_llr_value && (write_llr_table == LlrTableBits'(t)) &&
                  (write_llr_region == LlrRegionBits'(r))) begin
            llr_table_q[t][r] <= write_data_q[LlrBits-1:0];
          end
        end
      end
    end
  end

  // The table is scaled from its stored words in the cycle after the write,
  // through two pipeline stages, so the scaled values follow a write within
  // three cycles. A merge of the written word ahead of the scaler did not meet
  // 64 MHz.
  assign llr_write = write_llr_value || write_llr_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_start_q <= 1'b0;
      scale_table_q <= '0;
    end else begin
      scale_start_q <= llr_write;
      if (llr_write) begin
        scale_table_q <= write_llr_cfg ? write_llr_cfg_table : write_llr_table;
      end
    end
  end

  ryg_rrs_llr_scale u_llr_scale (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (scale_start_q),
      .start_table(scale_table_q),
      .llr_table  (llr_table_q[scale_table_q]),
      .llr_scale  (llr_cfg_q[scale_table_q].scale),
      .done       (scale_done),
      .done_table (scale_done_table),
      .llr_scaled (scale_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_scaled_q <= '0;
    end else if (scale_done) begin
      llr_scaled_q[scale_done_table] <= scale_result;
    end
  end

  assign regs_llr_cfg    = llr_cfg_q;
  assign regs_llr_scaled = llr_scaled_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // Each field is driven by one unit. The verdict outcomes and invalid
  // requests have no counter or interrupt of their own.
  // verilator lint_off UNUSEDSIGNAL
  rrs_events_t events;
  // verilator lint_on UNUSEDSIGNAL

  assign events = intake_regs_events | sched_regs_events | data_regs_events;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [IrqCount-1:0] irq_event;
  logic [IrqCount-1:0] irq_clear;
  logic [IrqCount-1:0] irq_status_d;
  logic [IrqCount-1:0] irq_mask_d;

  always_comb begin
    irq_event                    = '0;
    irq_event[IrqAbortDone]      = events.abort_done;
    irq_event[IrqRestoreDone]    = events.restore_done;
    irq_event[IrqPhyError]       = events.phy_error;
    irq_event[IrqDieTimeout]     = events.die_timeout;
    irq_event[IrqVerdictTimeout] = events.verdict_timeout;
    irq_event[IrqStray]          = events.verdict_stray || events.verdict_late;
    irq_event[IrqStrayBeat]      = events.stray_beat;
  end

  assign irq_clear = (write_core && (write_core_word == WordIrqStatus))
                     ? write_data_q[IrqCount-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_mask_d = (write_core && (write_core_word == WordIrqMask))
                      ? write_data_q[IrqCount-1:0] : irq_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_mask_q   <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_mask_q   <= irq_mask_d;
      irq_q        <= |(irq_status_d & irq_mask_d);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  logic [CounterCount-1:0] counter_event;

  always_comb begin
    counter_event                   = '0;
    counter_event[CntAccepted]      = events.accepted;
    counter_event[CntCompleted]     = events.completed;
    counter_event[CntArrayReads]    = events.array_read;
    counter_event[CntPolls]         = events.poll;
    counter_event[CntRetries]       = events.retry;
    counter_event[CntSoft]          = events.soft_attempt;
    counter_event[CntDeliveries]    = events.delivery;
    counter_event[CntStrayVerdicts] = events.verdict_stray || events.verdict_late;
    counter_event[CntStrayBeats]    = events.stray_beat;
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
