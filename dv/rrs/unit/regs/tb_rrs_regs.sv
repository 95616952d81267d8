// =============================================================================
// tb_rrs_regs.sv
// Unit testbench of the sequencer registers
// =============================================================================

module tb_rrs_regs;
  import ryg_pkg::ApbAddrBits;
  import ryg_pkg::ApbDataBits;
  import ryg_pkg::LevelBits;
  import ryg_pkg::LevelEntries;
  import ryg_pkg::ModeCount;
  import ryg_pkg::TemplateDepth;
  import ryg_pkg::TemplateIndexBits;
  import ryg_pkg::level_entry_t;
  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map, from the specification
  // ---------------------------------------------------------------------------
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned MapWords = 1 << (ApbAddrBits - 2);

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0004;
  localparam logic [15:0] AddrCmd = 16'h0008;
  localparam logic [15:0] AddrStatus = 16'h000C;
  localparam logic [15:0] AddrTags = 16'h0010;
  localparam logic [15:0] AddrIrqStatus = 16'h0014;
  localparam logic [15:0] AddrIrqMask = 16'h0018;
  localparam logic [15:0] AddrCfg = 16'h001C;
  localparam logic [15:0] AddrWatchdog = 16'h0020;
  localparam logic [15:0] AddrPollDelay = 16'h0024;
  localparam logic [15:0] AddrPollInterval = 16'h0028;
  localparam logic [15:0] AddrPollLimit = 16'h002C;
  localparam logic [15:0] AddrVerdictTimeout = 16'h0030;
  localparam logic [15:0] AddrStatusBits = 16'h0034;
  localparam logic [15:0] AddrHardLlr = 16'h0038;
  localparam logic [15:0] AddrCounter = 16'h0040;
  localparam logic [15:0] AddrLlrCfg = 16'h0080;
  localparam logic [15:0] AddrLlrTable = 16'h0100;
  localparam logic [15:0] AddrHistory = 16'h0180;
  localparam logic [15:0] AddrPageType = 16'h01C0;
  localparam logic [15:0] AddrLevel = 16'h0400;
  localparam logic [15:0] AddrMode = 16'h0500;
  localparam logic [15:0] AddrTemplate = 16'h0800;
  localparam logic [15:0] AddrTracked = 16'h1000;
  localparam logic [15:0] AddrRetry = 16'h2000;

  localparam logic [31:0] IdValue = 32'h5259_5253;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] StatusBitsReset = 32'h0000_0140;

  localparam logic [31:0] CmdAbort = 32'h1;
  localparam logic [31:0] CmdRestore = 32'h2;
  localparam logic [31:0] CmdClearCounters = 32'h4;

  localparam int unsigned IrqCount = 7;
  localparam int unsigned IrqAbortDone = 0;
  localparam int unsigned IrqRestoreDone = 1;
  localparam int unsigned IrqPhyError = 2;
  localparam int unsigned IrqDieTimeout = 3;
  localparam int unsigned IrqVerdictTimeout = 4;
  localparam int unsigned IrqStray = 5;
  localparam int unsigned IrqStrayBeat = 6;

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

  localparam int LlrLow = -32768;
  localparam int LlrHigh = 32767;

  typedef enum int {
    KindNone,
    KindRo,
    KindRw,
    KindW1c,
    KindCmd
  } reg_kind_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle watchdog
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #(HalfPeriod) clk = ~clk;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "cycle watchdog expired");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Wiring, named as in the top level
  // ---------------------------------------------------------------------------
  logic                                                   apb_psel = 1'b0;
  logic                                                   apb_penable = 1'b0;
  logic                                                   apb_pwrite = 1'b0;
  logic            [      ApbAddrBits-1:0]                apb_paddr = '0;
  logic            [      ApbDataBits-1:0]                apb_pwdata = '0;
  logic            [                  3:0]                apb_pstrb = '0;
  logic            [                  2:0]                apb_pprot = '0;
  logic            [      ApbDataBits-1:0]                apb_prdata;
  logic                                                   apb_pready;
  logic                                                   apb_pslverr;
  logic                                                   irq;

  rrs_cfg_t                                               regs_cfg;
  level_entry_t    [     LevelEntries-1:0]                regs_level_table;
  rrs_mode_entry_t [        ModeCount-1:0]                regs_mode_table;
  rrs_page_type_t  [    PageTypeCount-1:0]                regs_page_types;
  logic            [       GroupCount-1:0][ StepBits-1:0] regs_history;
  rrs_llr_cfg_t    [    LlrTableCount-1:0]                regs_llr_cfg;
  rrs_llr_scaled_t [    LlrTableCount-1:0]                regs_llr_scaled;
  logic                                                   regs_sched_abort;
  logic                                                   regs_sched_restore;

  logic            [        GroupBits-1:0]                levels_regs_group = '0;
  logic            [         StepBits-1:0]                levels_regs_step = '0;
  logic            [       ModeLevels-1:0][LevelBits-1:0] regs_levels_tracked;
  logic            [       ModeLevels-1:0][LevelBits-1:0] regs_levels_retry;
  logic            [TemplateIndexBits-1:0]                cmd_regs_tpl_index = '0;
  logic            [                 15:0]                regs_cmd_tpl_entry;

  logic                                                   sched_regs_history_write = 1'b0;
  logic            [        GroupBits-1:0]                sched_regs_history_group = '0;
  logic            [         StepBits-1:0]                sched_regs_history_step = '0;
  rrs_status_t                                            sched_regs_status = '0;
  rrs_events_t                                            intake_regs_events = '0;
  rrs_events_t                                            sched_regs_events = '0;
  rrs_events_t                                            data_regs_events = '0;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  ryg_rrs_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .regs_cfg                (regs_cfg),
      .regs_level_table        (regs_level_table),
      .regs_mode_table         (regs_mode_table),
      .regs_page_types         (regs_page_types),
      .regs_history            (regs_history),
      .regs_llr_cfg            (regs_llr_cfg),
      .regs_llr_scaled         (regs_llr_scaled),
      .regs_sched_abort        (regs_sched_abort),
      .regs_sched_restore      (regs_sched_restore),
      .levels_regs_group       (levels_regs_group),
      .levels_regs_step        (levels_regs_step),
      .regs_levels_tracked     (regs_levels_tracked),
      .regs_levels_retry       (regs_levels_retry),
      .cmd_regs_tpl_index      (cmd_regs_tpl_index),
      .regs_cmd_tpl_entry      (regs_cmd_tpl_entry),
      .sched_regs_history_write(sched_regs_history_write),
      .sched_regs_history_group(sched_regs_history_group),
      .sched_regs_history_step (sched_regs_history_step),
      .sched_regs_status       (sched_regs_status),
      .intake_regs_events      (intake_regs_events),
      .sched_regs_events       (sched_regs_events),
      .data_regs_events        (data_regs_events)
  );

  // ---------------------------------------------------------------------------
  // Map layout
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] llr_table_addr(input int unsigned t, input int unsigned r);
    return AddrLlrTable + 16'(32 * t + 4 * r);
  endfunction

  function automatic logic [15:0] tracked_addr(input int unsigned g, input int unsigned l);
    return AddrTracked + 16'(64 * g + 4 * l);
  endfunction

  function automatic logic [15:0] retry_addr(input int unsigned s, input int unsigned l);
    return AddrRetry + 16'(64 * s + 4 * l);
  endfunction

  function automatic bit level_slot_ok(input logic [15:0] addr);
    return addr[5:2] != 4'd15;
  endfunction

  function automatic reg_kind_e reg_kind(input logic [15:0] addr);
    if (addr[1:0] != 2'd0) return KindNone;
    if (addr < 16'h0080) begin
      case (addr)
        AddrId, AddrVersion, AddrStatus, AddrTags: return KindRo;
        AddrCmd: return KindCmd;
        AddrIrqStatus: return KindW1c;
        default: begin
          if (addr >= AddrIrqMask && addr <= AddrHardLlr) return KindRw;
          if (addr >= AddrCounter && addr <= 16'h0060) return KindRo;
          return KindNone;
        end
      endcase
    end
    if (addr >= 16'h0080 && addr < 16'h0090) return KindRw;
    if (addr >= 16'h0100 && addr < 16'h0200) return KindRw;
    if (addr >= 16'h0400 && addr < 16'h0400 + 16'(8 * LevelEntries)) return KindRw;
    if (addr >= 16'h0500 && addr < 16'h0510) return KindRw;
    if (addr >= 16'h0800 && addr < 16'h0A00) return KindRw;
    if (addr >= 16'h1000 && addr < 16'h1400 && level_slot_ok(addr)) return KindRw;
    if (addr >= 16'h2000 && addr < 16'h2800 && level_slot_ok(addr)) return KindRw;
    return KindNone;
  endfunction

  // Bits that a write stores and a read returns
  function automatic logic [31:0] rw_mask(input logic [15:0] addr);
    if (reg_kind(addr) != KindRw) return '0;
    case (addr)
      AddrIrqMask: return 32'h0000_007F;
      AddrCfg: return 32'h7F0F_3F13;
      AddrWatchdog, AddrPollDelay, AddrPollInterval, AddrPollLimit: return 32'h0000_FFFF;
      AddrVerdictTimeout: return 32'h00FF_FFFF;
      AddrStatusBits: return 32'h0000_FFFF;
      AddrHardLlr: return 32'h0000_000F;
      default: ;
    endcase
    if (addr < 16'h0100) return 32'h0000_0FFF;
    if (addr < 16'h0180) return 32'h0000_FFFF;
    if (addr < 16'h01C0) return 32'h0000_001F;
    if (addr < 16'h0200) return 32'h7FFF_0003;
    if (addr < 16'h0500) return addr[2] ? 32'h00FF_FFFF : 32'h87F3_7F7F;
    if (addr < 16'h0800) return 32'h0000_7F7F;
    if (addr < 16'h1000) return 32'h0000_FFFF;
    return 32'h0000_00FF;
  endfunction

  function automatic bit reg_locked(input logic [15:0] addr);
    return (addr == AddrCfg) || (addr >= 16'h01C0 && addr < 16'h0200)
        || (addr >= 16'h0400 && addr < 16'h0A00);
  endfunction

  function automatic bit status_busy(input rrs_status_t status);
    return (status.contexts_active != '0) || status.aborting || status.restore_busy;
  endfunction

  function automatic logic [31:0] status_word(input rrs_status_t status);
    logic [31:0] word = '0;
    word[7:0]   = status.contexts_active;
    word[11:8]  = status.dies_owned;
    word[15:12] = status.dies_unknown;
    word[19:16] = status.credits;
    word[21:20] = status.buffers_taken;
    word[24]    = status.aborting;
    word[25]    = status.restore_busy;
    word[26]    = status.restore_failed;
    word[31]    = status_busy(status);
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Scaled LLR reference, in real arithmetic
  // ---------------------------------------------------------------------------
  function automatic int negate_saturated(input int value);
    return (value == LlrLow) ? LlrHigh : -value;
  endfunction

  function automatic logic [ChanLlrBits-1:0] channel_llr(input int value, input int scale);
    real magnitude;
    int  rounded;
    magnitude = (value < 0) ? -value : value;
    rounded   = int'($floor(magnitude / (2.0 ** scale) + 0.5));
    if (rounded > ChanLlrMax) rounded = ChanLlrMax;
    return ChanLlrBits'((value < 0) ? -rounded : rounded);
  endfunction

  function automatic logic [ChanLlrBits-1:0] reference_llr(input int table_value[RegionCount],
                                                           input int scale, input int delta);
    int value;
    if (delta > 0) begin
      value = table_value[delta];
    end else if (delta < 0) begin
      value = negate_saturated(table_value[RegionCount-1+delta]);
    end else begin
      value = table_value[0];
      if (negate_saturated(table_value[RegionCount-1]) < value) begin
        value = negate_saturated(table_value[RegionCount-1]);
      end
    end
    return channel_llr(value, scale);
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // The model follows the specification: a write takes effect at the edge
  // that ends the access, a read returns the values before the edge that ends
  // its setup cycle, the history update wins over an APB write, a clear wins
  // over a count event and an event wins over its write-one.
  logic        [          31:0]                shadow                       [    MapWords];
  logic        [          31:0]                model_counter                [CounterCount];
  logic        [  IrqCount-1:0]                model_irq_status = '0;
  bit                                          model_live = 1'b0;
  bit                                          model_command_pending = 1'b0;
  bit                                          model_abort_pulse = 1'b0;
  bit                                          model_restore_pulse = 1'b0;
  logic        [ModeLevels-1:0][LevelBits-1:0] model_tracked_read = '0;
  logic        [ModeLevels-1:0][LevelBits-1:0] model_retry_read = '0;

  bit                                          setup_error = 1'b0;
  logic        [          31:0]                setup_read = '0;
  bit                                          setup_seen = 1'b0;

  int unsigned                                 count_abort = 0;
  int unsigned                                 count_restore = 0;
  int unsigned                                 meet_history = 0;
  int unsigned                                 meet_clear = 0;
  int unsigned                                 meet_irq = 0;
  int unsigned                                 meet_level_read = 0;
  int unsigned                                 scaled_checks = 0;

  function automatic logic [13:0] word_index(input logic [15:0] addr);
    return addr[15:2];
  endfunction

  function automatic logic [31:0] shadow_get(input logic [15:0] addr);
    return shadow[word_index(addr)];
  endfunction

  function automatic void model_reset();
    for (int unsigned i = 0; i < MapWords; i++) begin
      shadow[i] = '0;
    end
    shadow[AddrStatusBits[15:2]] = StatusBitsReset;
    for (int unsigned i = 0; i < CounterCount; i++) begin
      model_counter[i] = '0;
    end
    model_irq_status      = '0;
    model_command_pending = 1'b0;
    model_abort_pulse     = 1'b0;
    model_restore_pulse   = 1'b0;
  endfunction

  function automatic bit expect_error(input bit write, input logic [15:0] addr,
                                      input logic [31:0] data, input logic [3:0] strb,
                                      input bit lock_busy);
    reg_kind_e kind = reg_kind(addr);
    if (kind == KindNone) return 1'b1;
    if (!write) return 1'b0;
    if (strb != 4'hF || kind == KindRo) return 1'b1;
    if (reg_locked(addr) && lock_busy) return 1'b1;
    if (kind == KindCmd) begin
      if (data != CmdAbort && data != CmdRestore && data != CmdClearCounters) return 1'b1;
      if (data == CmdRestore && lock_busy) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] expect_read(input logic [15:0] addr);
    case (reg_kind(
        addr
    ))
      KindRo: begin
        case (addr)
          AddrId: return IdValue;
          AddrVersion: return VersionValue;
          AddrStatus: return status_word(sched_regs_status);
          AddrTags: return 32'(sched_regs_status.tags_reserved);
          default: return model_counter[(addr-AddrCounter)>>2];
        endcase
      end
      KindW1c: return 32'(model_irq_status);
      KindRw:  return shadow_get(addr) & rw_mask(addr);
      default: return '0;
    endcase
  endfunction

  function automatic rrs_events_t all_events();
    return intake_regs_events | sched_regs_events | data_regs_events;
  endfunction

  always @(posedge clk) begin
    rrs_events_t                    events;
    bit                             lock_busy;
    bit                             access_end;
    bit                             write_ok;
    bit                             clear;
    logic        [            31:0] data;
    logic        [CounterCount-1:0] counted;

    if (!rst_n) begin
      model_reset();
      model_live = 1'b0;
      setup_seen = 1'b0;
    end else begin
      events             = all_events();
      lock_busy          = status_busy(sched_regs_status) || model_command_pending;
      access_end         = apb_psel && apb_penable && setup_seen;
      write_ok           = access_end && apb_pwrite && !setup_error;
      data               = apb_pwdata;

      // Level reads see the tables before this edge
      model_tracked_read = '0;
      model_retry_read   = '0;
      for (int unsigned l = 0; l < ModeLevels; l++) begin
        model_tracked_read[l] =
            shadow[word_index(tracked_addr(levels_regs_group, l))][LevelBits-1:0];
        model_retry_read[l] = shadow[word_index(retry_addr(levels_regs_step, l))][LevelBits-1:0];
      end
      if (write_ok && (apb_paddr[15:6] == tracked_addr(
              levels_regs_group, 0
          ) >> 6 || apb_paddr[15:6] == retry_addr(
              levels_regs_step, 0
          ) >> 6)) begin
        meet_level_read++;
      end

      // Setup cycle
      if (apb_psel && !apb_penable) begin
        setup_error = expect_error(apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, lock_busy);
        setup_read  = expect_read(apb_paddr);
        setup_seen  = 1'b1;
      end else if (access_end) begin
        setup_seen = 1'b0;
      end

      // Writes at the end of the access
      clear = write_ok && (apb_paddr == AddrCmd) && (data == CmdClearCounters);
      model_abort_pulse = write_ok && (apb_paddr == AddrCmd) && (data == CmdAbort);
      model_restore_pulse = write_ok && (apb_paddr == AddrCmd) && (data == CmdRestore);
      model_command_pending = model_abort_pulse || model_restore_pulse;
      if (write_ok && reg_kind(apb_paddr) == KindRw) begin
        shadow[apb_paddr[15:2]] = data & rw_mask(apb_paddr);
      end
      if (write_ok && apb_paddr == AddrIrqStatus) begin
        if ((data[IrqCount-1:0] & events_irq(events)) != '0) meet_irq++;
        model_irq_status = model_irq_status & ~data[IrqCount-1:0];
      end
      model_irq_status = model_irq_status | events_irq(events);

      // History update from the scheduler
      if (sched_regs_history_write) begin
        if (write_ok && apb_paddr == AddrHistory + 16'(4 * sched_regs_history_group)) begin
          meet_history++;
        end
        shadow[(AddrHistory>>2)+14'(sched_regs_history_group)] = 32'(sched_regs_history_step);
      end

      // Counters
      counted = events_count(events);
      for (int unsigned i = 0; i < CounterCount; i++) begin
        if (clear) begin
          if (counted[i]) meet_clear++;
          model_counter[i] = '0;
        end else if (counted[i]) begin
          model_counter[i] = model_counter[i] + 1;
        end
      end

      model_live = 1'b1;
    end
  end

  function automatic logic [IrqCount-1:0] events_irq(input rrs_events_t events);
    logic [IrqCount-1:0] bits = '0;
    bits[IrqAbortDone]      = events.abort_done;
    bits[IrqRestoreDone]    = events.restore_done;
    bits[IrqPhyError]       = events.phy_error;
    bits[IrqDieTimeout]     = events.die_timeout;
    bits[IrqVerdictTimeout] = events.verdict_timeout;
    bits[IrqStray]          = events.verdict_stray || events.verdict_late;
    bits[IrqStrayBeat]      = events.stray_beat;
    return bits;
  endfunction

  function automatic logic [CounterCount-1:0] events_count(input rrs_events_t events);
    logic [CounterCount-1:0] bits = '0;
    bits[CntAccepted]      = events.accepted;
    bits[CntCompleted]     = events.completed;
    bits[CntArrayReads]    = events.array_read;
    bits[CntPolls]         = events.poll;
    bits[CntRetries]       = events.retry;
    bits[CntSoft]          = events.soft_attempt;
    bits[CntDeliveries]    = events.delivery;
    bits[CntStrayVerdicts] = events.verdict_stray || events.verdict_late;
    bits[CntStrayBeats]    = events.stray_beat;
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, every cycle
  // ---------------------------------------------------------------------------
  localparam int ScaleLag = 2;
  logic [ChanLlrBits-1:0] scaled_history       [ScaleLag+1][LlrTableCount][SoftDeltas];
  logic                   scaled_primed = 1'b0;

  function automatic void check_outputs();
    logic [31:0] word;
    logic [31:0] word1;
    int          table_value[RegionCount];
    int          scale;

    word = shadow_get(AddrCfg);
    if (regs_cfg.die_last !== word[1:0] || regs_cfg.history_enable !== word[4]
        || regs_cfg.retry_steps !== word[13:8] || regs_cfg.restore_modes !== word[19:16]
        || regs_cfg.poll_start !== word[30:24]) begin
      fail($sformatf("regs_cfg CFG fields %p, CFG %h", regs_cfg, word));
    end
    if (regs_cfg.watchdog !== shadow[word_index(
            AddrWatchdog
        )][15:0] || regs_cfg.poll_delay !== shadow[word_index(
            AddrPollDelay
        )][15:0] || regs_cfg.poll_interval !== shadow[word_index(
            AddrPollInterval
        )][15:0] || regs_cfg.poll_limit !== shadow[word_index(
            AddrPollLimit
        )][15:0] || regs_cfg.verdict_timeout !== shadow[word_index(
            AddrVerdictTimeout
        )][23:0] || regs_cfg.ready_mask !== shadow[word_index(
            AddrStatusBits
        )][7:0] || regs_cfg.fail_mask !== shadow[word_index(
            AddrStatusBits
        )][15:8] || regs_cfg.hard_llr !== shadow[word_index(
            AddrHardLlr
        )][3:0]) begin
      fail($sformatf("regs_cfg timer or mask fields %p", regs_cfg));
    end

    for (int unsigned i = 0; i < LevelEntries; i++) begin
      word  = shadow_get(AddrLevel + 16'(8 * i));
      word1 = shadow_get(AddrLevel + 16'(8 * i + 4));
      if (regs_level_table[i].change_start !== word[6:0]
          || regs_level_table[i].read_start !== word[14:8]
          || regs_level_table[i].encoding !== word[17:16]
          || regs_level_table[i].field_width !== word[23:20]
          || regs_level_table[i].bit_pos !== word[26:24]
          || regs_level_table[i].polarity !== word[31]
          || regs_level_table[i].const_bits !== word1[7:0]
          || regs_level_table[i].min_offset !== word1[15:8]
          || regs_level_table[i].max_offset !== word1[23:16]) begin
        fail($sformatf("level entry %0d is %p, words %h %h", i, regs_level_table[i], word, word1));
      end
    end

    for (int unsigned m = 0; m < ModeCount; m++) begin
      word = shadow_get(AddrMode + 16'(4 * m));
      if (regs_mode_table[m].read_start !== word[6:0]
          || regs_mode_table[m].dout_start !== word[14:8]) begin
        fail($sformatf("mode entry %0d is %p, word %h", m, regs_mode_table[m], word));
      end
    end

    for (int unsigned p = 0; p < PageTypeCount; p++) begin
      word = shadow_get(AddrPageType + 16'(4 * p));
      if (regs_page_types[p].mode !== word[1:0] || regs_page_types[p].level_mask !== word[30:16])
      begin
        fail($sformatf("page type %0d is %p, word %h", p, regs_page_types[p], word));
      end
    end

    for (int unsigned g = 0; g < GroupCount; g++) begin
      if (regs_history[g] !== shadow[word_index(AddrHistory+16'(4*g))][4:0]) begin
        fail($sformatf(
             "history %0d is %0d, expected %0d",
             g,
             regs_history[g],
             shadow[word_index(
                 AddrHistory+16'(4*g)
             )][4:0]
             ));
      end
    end

    for (int unsigned t = 0; t < LlrTableCount; t++) begin
      word = shadow_get(AddrLlrCfg + 16'(4 * t));
      if (regs_llr_cfg[t].soft_step !== word[7:0] || regs_llr_cfg[t].scale !== word[11:8]) begin
        fail($sformatf("LLR_CFG %0d is %p, word %h", t, regs_llr_cfg[t], word));
      end
      scale = int'(word[11:8]);
      for (int unsigned r = 0; r < RegionCount; r++) begin
        table_value[r] = int'($signed(shadow[word_index(llr_table_addr(t, r))][15:0]));
      end
      // The scaled values follow the stored table by ScaleLag cycles
      for (int lag = ScaleLag; lag > 0; lag--) scaled_history[lag][t] = scaled_history[lag-1][t];
      for (int d = -3; d <= 3; d++) begin
        scaled_history[0][t][d+3] = reference_llr(table_value, scale, d);
        if (!scaled_primed) begin
          for (int lag = 1; lag <= ScaleLag; lag++) begin
            scaled_history[lag][t][d+3] = scaled_history[0][t][d+3];
          end
        end
      end
      for (int d = -3; d <= 3; d++) begin
        if (regs_llr_scaled[t][d+3] !== scaled_history[ScaleLag][t][d+3]) begin
          fail($sformatf(
               "table %0d scale %0d d %0d scaled %0d, expected %0d",
               t,
               scale,
               d,
               $signed(
                   regs_llr_scaled[t][d+3]
               ),
               $signed(
                   scaled_history[ScaleLag][t][d+3]
               )
               ));
        end
        scaled_checks++;
      end
    end

    if (regs_levels_tracked !== model_tracked_read) begin
      fail($sformatf("tracked read %h, expected %h", regs_levels_tracked, model_tracked_read));
    end
    if (regs_levels_retry !== model_retry_read) begin
      fail($sformatf("retry read %h, expected %h", regs_levels_retry, model_retry_read));
    end

    if (regs_cmd_tpl_entry !== shadow[word_index(
            AddrTemplate+16'(4*cmd_regs_tpl_index)
        )][15:0]) begin
      fail($sformatf("template %0d reads %h", cmd_regs_tpl_index, regs_cmd_tpl_entry));
    end

    if (regs_sched_abort !== model_abort_pulse || regs_sched_restore !== model_restore_pulse) begin
      fail($sformatf(
           "command pulses abort %0d restore %0d, expected %0d %0d",
           regs_sched_abort,
           regs_sched_restore,
           model_abort_pulse,
           model_restore_pulse
           ));
    end

    if (irq !== |(model_irq_status & shadow[word_index(AddrIrqMask)][IrqCount-1:0])) begin
      fail($sformatf("irq %0d, status %h mask %h", irq, model_irq_status, shadow_get(AddrIrqMask)));
    end
  endfunction

  bit random_reads = 1'b1;

  // Checks first, then new read addresses, so a combinational read is checked
  // with the index it has held for half a cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      if (apb_pready !== 1'b0 || irq !== 1'b0 || regs_sched_abort !== 1'b0
          || regs_sched_restore !== 1'b0) begin
        fail("outputs active in reset");
      end
      scaled_primed = 1'b0;
    end else if (model_live) begin
      check_outputs();
      scaled_primed = 1'b1;
    end
    if (random_reads && !hook_level_read) begin
      levels_regs_group  = GroupBits'($urandom);
      levels_regs_step   = StepBits'($urandom);
      cmd_regs_tpl_index = TemplateIndexBits'($urandom);
    end
  end

  always @(posedge clk) begin
    if (rst_n && regs_sched_abort) count_abort++;
    if (rst_n && regs_sched_restore) count_restore++;
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // Drivers that act in the access cycle of the next transfer
  bit                hook_history = 1'b0;
  logic        [3:0] hook_group = '0;
  logic        [4:0] hook_step = '0;
  rrs_events_t       hook_events = '0;
  bit                hook_level_read = 1'b0;
  logic        [3:0] hook_read_group = '0;
  logic        [4:0] hook_read_step = '0;

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error);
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
    if (hook_history) begin
      sched_regs_history_write = 1'b1;
      sched_regs_history_group = hook_group;
      sched_regs_history_step  = hook_step;
    end
    if (hook_events != '0) begin
      sched_regs_events = hook_events;
    end
    if (hook_level_read) begin
      levels_regs_group = hook_read_group;
      levels_regs_step  = hook_read_step;
    end
    rdata = apb_prdata;
    error = apb_pslverr;
    if (!rst_n || !model_live) begin
      // A reset cut the transfer, and nothing is checked
    end else if (apb_pready !== 1'b1) begin
      fail($sformatf("no ready in the access cycle to %h", addr));
    end else if (error !== setup_error) begin
      fail($sformatf(
           "%s of %h data %h strobes %h: PSLVERR %0d, expected %0d",
           write ? "write" : "read",
           addr,
           wdata,
           strb,
           error,
           setup_error
           ));
    end else if (!write && rdata !== (setup_error ? 32'h0 : setup_read)) begin
      fail($sformatf("read of %h returned %h, expected %h", addr, rdata, setup_read));
    end
    @(posedge clk);
    #1;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    if (hook_history) begin
      sched_regs_history_write = 1'b0;
      hook_history = 1'b0;
    end
    if (hook_events != '0) begin
      sched_regs_events = '0;
      hook_events = '0;
    end
    hook_level_read = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    apb_access(1'b1, addr, data, strb, rdata, error);
  endtask

  task automatic apb_read(input logic [15:0] addr);
    logic [31:0] rdata;
    bit error;
    apb_access(1'b0, addr, 32'($urandom), 4'h0, rdata, error);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Address lists
  // ---------------------------------------------------------------------------
  logic [15:0] rw_addrs[$];
  logic [15:0] mapped_addrs[$];
  logic [15:0] unmapped_addrs[$];

  task automatic build_lists();
    for (int unsigned a = 0; a < 16'h3000; a += 4) begin
      case (reg_kind(
          16'(a)
      ))
        KindNone: unmapped_addrs.push_back(16'(a));
        KindRw: begin
          rw_addrs.push_back(16'(a));
          mapped_addrs.push_back(16'(a));
        end
        default:  mapped_addrs.push_back(16'(a));
      endcase
    end
    unmapped_addrs.push_back(16'hFFFC);
    unmapped_addrs.push_back(16'h4000);
    unmapped_addrs.push_back(16'h8000);
  endtask

  task automatic read_all();
    foreach (mapped_addrs[i]) apb_read(mapped_addrs[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_first_access();
    // Setup cycle in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = AddrId;
    @(negedge clk);
    apb_penable = 1'b1;
    if (apb_pready !== 1'b1 || apb_prdata !== IdValue || apb_pslverr !== 1'b0) begin
      fail($sformatf("first read after reset: ready %0d data %h", apb_pready, apb_prdata));
    end
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;

    // A write in the first cycle after reset takes effect
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    apb_write(AddrWatchdog, 32'h0000_1234);
    apb_read(AddrWatchdog);

    // A transfer whose setup cycle falls in reset is answered after it
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = AddrVersion;
    @(negedge clk);
    rst_n = 1'b1;
    apb_penable = 1'b1;
    @(negedge clk);
    if (apb_pready !== 1'b1 || apb_prdata !== VersionValue) begin
      fail($sformatf("access across reset: ready %0d data %h", apb_pready, apb_prdata));
    end
    @(posedge clk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    $display("first access after reset done");
  endtask

  task automatic test_reset_values();
    apply_reset(4);
    read_all();
    $display("reset values of %0d words checked", mapped_addrs.size());
  endtask

  task automatic test_readback();
    logic [15:0] order[$];
    order = rw_addrs;
    order.shuffle();
    foreach (order[i]) apb_write(order[i], $urandom);
    read_all();
    order.shuffle();
    foreach (order[i]) apb_write(order[i], $urandom);
    read_all();
    foreach (rw_addrs[i]) apb_write(rw_addrs[i], 32'hFFFF_FFFF);
    read_all();
    $display("read-back of %0d words checked", rw_addrs.size());
  endtask

  task automatic test_status();
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      sched_regs_status = rrs_status_t'({$urandom, $urandom});
      if (i % 4 == 0) sched_regs_status.contexts_active = '0;
      apb_read(AddrStatus);
      apb_read(AddrTags);
    end
    @(negedge clk);
    sched_regs_status = '0;
    $display("STATUS and TAGS checked");
  endtask

  task automatic test_errors();
    // Unmapped
    foreach (unmapped_addrs[i]) begin
      if (i % 3 == 0 || unmapped_addrs[i] < 16'h0A00 || unmapped_addrs[i] >= 16'h2800) begin
        apb_read(unmapped_addrs[i]);
        apb_write(unmapped_addrs[i], $urandom);
      end
    end

    // Misaligned, to every kind of register
    foreach (mapped_addrs[i]) begin
      if (i % 7 == 0 || mapped_addrs[i] < 16'h0100) begin
        for (int unsigned b = 1; b < 4; b++) begin
          apb_read(mapped_addrs[i] + 16'(b));
          apb_write(mapped_addrs[i] + 16'(b), $urandom);
        end
      end
    end

    // Partial strobes
    for (int unsigned s = 0; s < 15; s++) begin
      apb_write(AddrWatchdog, $urandom, 4'(s));
      apb_write(AddrCmd, CmdClearCounters, 4'(s));
      apb_write(tracked_addr(3, 4), $urandom, 4'(s));
      apb_write(AddrTemplate + 16'h0010, $urandom, 4'(s));
      apb_write(AddrIrqStatus, 32'h7F, 4'(s));
    end
    apb_read(AddrWatchdog);

    // Read-only registers
    foreach (mapped_addrs[i]) begin
      if (reg_kind(mapped_addrs[i]) == KindRo) begin
        apb_write(mapped_addrs[i], 32'hFFFF_FFFF);
        apb_read(mapped_addrs[i]);
      end
    end

    // Bad commands
    apb_write(AddrCmd, 32'h0);
    apb_write(AddrCmd, 32'h3);
    apb_write(AddrCmd, 32'h5);
    apb_write(AddrCmd, 32'h6);
    apb_write(AddrCmd, 32'h7);
    apb_write(AddrCmd, 32'h8);
    apb_write(AddrCmd, 32'h8000_0001);
    apb_write(AddrCmd, 32'h0001_0002);
    apb_write(AddrCmd, 32'h0000_0104);
    for (int i = 0; i < 50; i++) begin
      apb_write(AddrCmd, $urandom | 32'h8);
    end
    apb_read(AddrCmd);
    wait_cycles(2);
    if (count_abort != 0 || count_restore != 0) begin
      fail("a refused command pulsed");
    end
    $display("PSLVERR cases checked");
  endtask

  task automatic lock_pass(input rrs_status_t status);
    @(negedge clk);
    sched_regs_status = status;
    apb_write(AddrCfg, $urandom);
    apb_write(AddrPageType + 16'h0008, $urandom);
    apb_write(AddrLevel + 16'h0010, $urandom);
    apb_write(AddrLevel + 16'h00CC, $urandom);
    apb_write(AddrMode + 16'h000C, $urandom);
    apb_write(AddrTemplate + 16'h01FC, $urandom);
    apb_write(AddrWatchdog, $urandom);
    apb_write(tracked_addr(15, 14), $urandom);
    apb_write(retry_addr(31, 0), $urandom);
    apb_write(AddrHistory + 16'h003C, $urandom);
    apb_write(llr_table_addr(3, 7), $urandom);
    apb_write(AddrLlrCfg + 16'h000C, $urandom);
    apb_write(AddrStatusBits, $urandom);
    apb_write(AddrCmd, CmdRestore);
    apb_write(AddrCmd, CmdClearCounters);
    apb_read(AddrCfg);
    apb_read(AddrPageType + 16'h0008);
    apb_read(AddrLevel + 16'h0010);
    apb_read(AddrLevel + 16'h00CC);
    apb_read(AddrMode + 16'h000C);
    apb_read(AddrTemplate + 16'h01FC);
    apb_read(AddrStatus);
  endtask

  task automatic test_lock();
    rrs_status_t status;
    int unsigned restores;

    for (int unsigned c = 0; c < CtxCount; c++) begin
      status = '0;
      status.contexts_active = CtxCount'(1) << c;
      lock_pass(status);
    end
    status = '0;
    status.aborting = 1'b1;
    lock_pass(status);
    status = '0;
    status.restore_busy = 1'b1;
    lock_pass(status);

    // Fields that do not make the block busy
    status = rrs_status_t'({$urandom, $urandom});
    status.contexts_active = '0;
    status.aborting = 1'b0;
    status.restore_busy = 1'b0;
    restores = count_restore;
    lock_pass(status);
    wait_cycles(2);
    if (count_restore != restores + 1) begin
      fail("CMD.RESTORE while idle gave no pulse");
    end

    // The cycle after an accepted ABORT or RESTORE counts as busy
    @(negedge clk);
    sched_regs_status = '0;
    apb_write(AddrCmd, CmdAbort);
    apb_write(AddrCfg, 32'h0000_0003);
    apb_write(AddrCfg, 32'h0000_0002);
    apb_write(AddrCmd, CmdRestore);
    apb_write(AddrCmd, CmdRestore);
    apb_write(AddrTemplate, 32'h0000_1234);
    apb_write(AddrTemplate, 32'h0000_4321);
    apb_read(AddrCfg);
    apb_read(AddrTemplate);
    $display("lock rule checked");
  endtask

  task automatic test_commands();
    int unsigned aborts = count_abort;
    int unsigned restores = count_restore;
    @(negedge clk);
    sched_regs_status = '0;
    apb_write(AddrCmd, CmdAbort);
    wait_cycles(3);
    apb_write(AddrCmd, CmdRestore);
    wait_cycles(3);
    apb_write(AddrCmd, CmdClearCounters);
    wait_cycles(3);
    // Abort is taken while busy too
    sched_regs_status.contexts_active = 8'h81;
    apb_write(AddrCmd, CmdAbort);
    apb_write(AddrCmd, CmdRestore);
    wait_cycles(3);
    sched_regs_status = '0;
    if (count_abort != aborts + 2 || count_restore != restores + 1) begin
      fail(
          $sformatf(
          "command pulses: %0d aborts, %0d restores", count_abort - aborts, count_restore - restores
          ));
    end
    $display("command pulses checked");
  endtask

  task automatic test_history();
    // Scheduler update alone
    for (int unsigned g = 0; g < GroupCount; g++) begin
      @(negedge clk);
      sched_regs_history_write = 1'b1;
      sched_regs_history_group = GroupBits'(g);
      sched_regs_history_step  = StepBits'($urandom);
      @(negedge clk);
      sched_regs_history_write = 1'b0;
    end

    // Scheduler update in the access cycle of a write to the same and to
    // another entry
    for (int unsigned g = 0; g < GroupCount; g++) begin
      hook_history = 1'b1;
      hook_group   = GroupBits'(g);
      hook_step    = StepBits'($urandom);
      apb_write(AddrHistory + 16'(4 * g), $urandom);
      apb_read(AddrHistory + 16'(4 * g));
      hook_history = 1'b1;
      hook_group   = GroupBits'(g + 1);
      hook_step    = StepBits'($urandom);
      apb_write(AddrHistory + 16'(4 * g), $urandom);
      apb_read(AddrHistory + 16'(4 * g));
      apb_read(AddrHistory + 16'(4 * ((g + 1) % GroupCount)));
    end

    // Update in the setup cycle, before the write ends
    for (int unsigned g = 0; g < 4; g++) begin
      fork
        apb_write(AddrHistory + 16'(4 * g), 32'h1F);
        begin
          @(negedge clk);
          sched_regs_history_write = 1'b1;
          sched_regs_history_group = GroupBits'(g);
          sched_regs_history_step  = 5'h0A;
          @(negedge clk);
          sched_regs_history_write = 1'b0;
        end
      join
      apb_read(AddrHistory + 16'(4 * g));
    end
    $display("history priority checked");
  endtask

  task automatic load_llr_table(input int unsigned t, input int values[RegionCount]);
    for (int unsigned r = 0; r < RegionCount; r++) begin
      apb_write(llr_table_addr(t, r), 32'(values[r]));
    end
  endtask

  task automatic test_llr_scaled();
    int specials[5] = '{LlrHigh, LlrLow, 0, 1, -1};
    int values[RegionCount];

    for (int unsigned scale = 0; scale < 16; scale++) begin
      for (int unsigned t = 0; t < LlrTableCount; t++) begin
        apb_write(AddrLlrCfg + 16'(4 * t), {20'd0, 4'(scale), 8'($urandom)});

        // Every special value in every region
        foreach (specials[k]) begin
          for (int unsigned r = 0; r < RegionCount; r++) begin
            values[r] = specials[(k+r)%5];
          end
          load_llr_table(t, values);
        end

        // Every pair at the centre, where the two outer regions meet
        foreach (specials[a]) begin
          foreach (specials[b]) begin
            apb_write(llr_table_addr(t, 0), 32'(specials[a]));
            apb_write(llr_table_addr(t, RegionCount - 1), 32'(specials[b]));
          end
        end

        // Random values, wide and near the rounding points
        for (int n = 0; n < 3; n++) begin
          for (int unsigned r = 0; r < RegionCount; r++) begin
            case ($urandom_range(
                0, 2
            ))
              0: values[r] = int'($signed(16'($urandom)));
              1: values[r] = $urandom_range(0, 64) - 32;
              default:
              values[r] = (int'($urandom_range(0, 31)) - 15) * (1 << scale) +
                  ((scale > 0) ? (1 << (scale - 1)) : 0) - $urandom_range(0, 1);
            endcase
          end
          load_llr_table(t, values);
        end
      end
    end

    // Scale changes alone rescale the stored table
    for (int unsigned scale = 0; scale < 16; scale++) begin
      apb_write(AddrLlrCfg + 16'h0004, {20'd0, 4'(scale), 8'h11});
    end
    for (int unsigned t = 0; t < LlrTableCount; t++) begin
      for (int unsigned r = 0; r < RegionCount; r++) apb_read(llr_table_addr(t, r));
      apb_read(AddrLlrCfg + 16'(4 * t));
    end
    $display("scaled LLRs checked, %0d values compared", scaled_checks);
  endtask

  task automatic test_level_reads();
    // Writes that end in the cycle a read of the same row is taken
    for (int i = 0; i < 200; i++) begin
      logic [3:0] g = 4'($urandom);
      logic [4:0] s = 5'($urandom);
      hook_level_read = 1'b1;
      hook_read_group = g;
      hook_read_step  = s;
      if (i % 2 == 0) begin
        apb_write(tracked_addr(g, $urandom_range(0, ModeLevels - 1)), $urandom);
      end else begin
        apb_write(retry_addr(s, $urandom_range(0, ModeLevels - 1)), $urandom);
      end
    end
    $display("registered level reads checked");
  endtask

  task automatic pulse_events(input int unsigned source, input rrs_events_t events);
    @(negedge clk);
    case (source)
      0: intake_regs_events = events;
      1: sched_regs_events = events;
      default: data_regs_events = events;
    endcase
    @(negedge clk);
    intake_regs_events = '0;
    sched_regs_events  = '0;
    data_regs_events   = '0;
  endtask

  task automatic read_counters();
    for (int unsigned i = 0; i < CounterCount; i++) apb_read(AddrCounter + 16'(4 * i));
  endtask

  task automatic test_counters();
    rrs_events_t events;

    apb_write(AddrCmd, CmdClearCounters);
    read_counters();

    // Every field alone, from every source
    for (int unsigned f = 0; f < $bits(rrs_events_t); f++) begin
      for (int unsigned source = 0; source < 3; source++) begin
        pulse_events(source, rrs_events_t'(1) << f);
      end
      read_counters();
    end

    // Random events from all sources at once, back to back
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      intake_regs_events = rrs_events_t'($urandom);
      sched_regs_events  = rrs_events_t'($urandom);
      data_regs_events   = rrs_events_t'($urandom);
    end
    @(negedge clk);
    intake_regs_events = '0;
    sched_regs_events  = '0;
    data_regs_events   = '0;
    read_counters();

    // Wrap at 2^32, from a count loaded near the top
    @(negedge clk);
    force u_regs.counter_q = {CounterCount{32'hFFFF_FFFE}};
    for (int unsigned i = 0; i < CounterCount; i++) model_counter[i] = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_regs.counter_q;
    read_counters();
    for (int n = 0; n < 3; n++) pulse_events(n, '1);
    read_counters();

    // Clear with an event in its access cycle
    events = '1;
    hook_events = events;
    apb_write(AddrCmd, CmdClearCounters);
    read_counters();
    pulse_events(1, events);
    read_counters();
    $display("counters checked");
  endtask

  task automatic test_irq();
    rrs_events_t events;

    apb_write(AddrIrqMask, 32'h0);
    apb_write(AddrIrqStatus, 32'h7F);
    apb_read(AddrIrqStatus);

    // Each cause alone, masked and unmasked
    for (int unsigned f = 0; f < $bits(rrs_events_t); f++) begin
      pulse_events(f % 3, rrs_events_t'(1) << f);
      apb_read(AddrIrqStatus);
      apb_write(AddrIrqMask, 32'h7F);
      wait_cycles(2);
      apb_write(AddrIrqStatus, 32'h7F);
      apb_read(AddrIrqStatus);
      apb_write(AddrIrqMask, 32'h0);
    end

    // Masks one bit at a time
    for (int unsigned b = 0; b < IrqCount; b++) begin
      apb_write(AddrIrqMask, 32'(1) << b);
      events = '1;
      pulse_events(2, events);
      apb_read(AddrIrqStatus);
      apb_write(AddrIrqStatus, ~(32'(1) << b));
      apb_read(AddrIrqStatus);
      apb_write(AddrIrqStatus, 32'(1) << b);
      apb_read(AddrIrqStatus);
    end

    // Write one in the cycle of the event leaves the bit set
    apb_write(AddrIrqMask, 32'h7F);
    for (int unsigned f = 0; f < $bits(rrs_events_t); f++) begin
      pulse_events(0, '1);
      hook_events = rrs_events_t'(1) << f;
      apb_write(AddrIrqStatus, 32'h7F);
      apb_read(AddrIrqStatus);
    end
    apb_write(AddrIrqStatus, 32'h7F);
    apb_write(AddrIrqMask, 32'h0);
    $display("interrupts checked");
  endtask

  // Random traffic on every input, checked by the scoreboard
  bit traffic = 1'b0;

  always @(negedge clk) begin
    if (traffic) begin
      intake_regs_events = ($urandom_range(0, 3) == 0) ? rrs_events_t'($urandom) : '0;
      sched_regs_events = ($urandom_range(0, 3) == 0) ? rrs_events_t'($urandom) : '0;
      data_regs_events = ($urandom_range(0, 3) == 0) ? rrs_events_t'($urandom) : '0;
      sched_regs_history_write = ($urandom_range(0, 7) == 0);
      sched_regs_history_group = GroupBits'($urandom);
      sched_regs_history_step = StepBits'($urandom);
      if ($urandom_range(0, 15) == 0) begin
        sched_regs_status = rrs_status_t'({$urandom, $urandom});
        if ($urandom_range(0, 1) == 0) begin
          sched_regs_status.contexts_active = '0;
          sched_regs_status.aborting = 1'b0;
          sched_regs_status.restore_busy = 1'b0;
        end
      end
    end
  end

  task automatic stop_traffic();
    @(negedge clk);
    traffic = 1'b0;
    #1;
    intake_regs_events = '0;
    sched_regs_events = '0;
    data_regs_events = '0;
    sched_regs_history_write = 1'b0;
    sched_regs_status = '0;
  endtask

  task automatic random_access();
    logic [15:0] addr;
    logic [31:0] data;
    case ($urandom_range(
        0, 9
    ))
      0: addr = unmapped_addrs[$urandom_range(0, unmapped_addrs.size()-1)];
      1, 2: addr = 16'($urandom_range(0, 16'h0060)) & 16'hFFFC;
      3: addr = AddrCmd;
      default: addr = mapped_addrs[$urandom_range(0, mapped_addrs.size()-1)];
    endcase
    if ($urandom_range(0, 15) == 0) addr = addr | 16'($urandom_range(1, 3));
    data = $urandom;
    if (addr == AddrCmd && $urandom_range(0, 3) != 0) begin
      data = (32'(1) << $urandom_range(0, 2));
      if (data == CmdAbort && $urandom_range(0, 1) == 0) data = CmdClearCounters;
    end
    if ($urandom_range(0, 1) == 0) begin
      apb_write(addr, data, ($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hF);
    end else begin
      apb_read(addr);
    end
  endtask

  task automatic test_random();
    @(negedge clk);
    traffic = 1'b1;
    for (int i = 0; i < 20000; i++) begin
      random_access();
      if ($urandom_range(0, 7) == 0) wait_cycles($urandom_range(1, 3));
    end
    stop_traffic();
    read_all();
    $display("random traffic checked");
  endtask

  task automatic test_reset_in_traffic();
    logic [31:0] expected;
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      traffic = 1'b1;
      for (int i = 0; i < 300; i++) begin
        random_access();
      end
      // Reset lands in the middle of a transfer
      fork
        random_access();
        begin
          wait_cycles(1);
          case (n % 3)
            0: #2;
            1: #7;
            default: #12;
          endcase
          rst_n = 1'b0;
        end
      join
      traffic = 1'b0;
      wait_cycles(3);
      @(negedge clk);
      intake_regs_events = '0;
      sched_regs_events = '0;
      data_regs_events = '0;
      sched_regs_history_write = 1'b0;
      sched_regs_status = '0;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      @(posedge clk);
      #1;
      rst_n = 1'b1;
      if (n % 2 == 0) begin
        apb_read(AddrStatusBits);
      end else begin
        apb_write(AddrHardLlr, 32'h0000_0007);
      end
      read_all();
      // Only reset values remain, and the one write after reset
      foreach (rw_addrs[i]) begin
        expected = (rw_addrs[i] == AddrStatusBits) ? StatusBitsReset : '0;
        if (n % 2 == 1 && rw_addrs[i] == AddrHardLlr) expected = 32'h0000_0007;
        if (shadow_get(rw_addrs[i]) != expected) begin
          fail($sformatf("model not at reset value at %h", rw_addrs[i]));
        end
      end
    end
    $display("reset in traffic checked");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    model_reset();
    build_lists();
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);

    test_first_access();
    test_reset_values();
    test_readback();
    test_status();
    test_errors();
    test_lock();
    test_commands();
    test_history();
    test_llr_scaled();
    test_level_reads();
    test_counters();
    test_irq();
    test_random();
    test_reset_in_traffic();

    if (meet_history == 0 || meet_clear == 0 || meet_irq == 0 || meet_level_read == 0) begin
      fail($sformatf(
           "meetings not reached: history %0d clear %0d irq %0d level read %0d",
           meet_history,
           meet_clear,
           meet_irq,
           meet_level_read
           ));
    end
    $display("meetings: history %0d, clear %0d, irq %0d, level read %0d", meet_history, meet_clear,
             meet_irq, meet_level_read);

    if (errors != 0) begin
      $fatal(1, "FAIL rrs-regs, %0d errors", errors);
    end
    $display("PASS rrs-regs");
    $finish;
  end

endmodule
