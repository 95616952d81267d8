// =============================================================================
// ryg_cmd_seq.sv
// Command sequencer from templates to PHY entries
// =============================================================================

module ryg_cmd_seq
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command tables and watchdog
    input  logic                regs_seq_table_write_valid,
    input  table_write_t        regs_seq_table_write,
    input  logic                regs_seq_table_read_valid,
    input  table_write_t        regs_seq_table_read,
    output logic                seq_regs_table_read_data_valid,
    output logic         [31:0] seq_regs_table_read_data,
    input  logic         [31:0] regs_seq_watchdog,

    // Sweep controller
    input  logic                              sweep_seq_req_valid,
    input  seq_req_t                          sweep_seq_req,
    output logic                              seq_sweep_req_ready,
    output logic                              seq_sweep_idle,
    output logic                              seq_sweep_timeout,
    output logic                              seq_sweep_restore_timeout,
    input  logic         [LevelEntryBits-1:0] sweep_seq_level_select,
    output level_entry_t                      seq_sweep_level_entry,
    input  logic                              sweep_unit_stop,

    // PHY command entries
    output logic       phy_cmd_valid,
    input  logic       phy_cmd_ready,
    output phy_entry_t phy_cmd_entry,
    output logic       phy_flush,

    // Delta engine
    input  logic      dlt_seq_credit,
    output logic      seq_dlt_dout_start,
    output read_ctx_t seq_dlt_ctx,
    input  logic      dlt_seq_burst_busy,
    input  logic      dlt_seq_beat,

    // Status
    output logic seq_regs_busy,
    output logic seq_regs_dout_hold,
    output logic seq_regs_restore_pending,
    input  logic regs_seq_restore_discard
);

  // ---------------------------------------------------------------------------
  // Template slots of a request
  // ---------------------------------------------------------------------------
  // Slot 0 is the level change (the restore's change at SeqOpStart and
  // SeqOpEnd), slot 1 the job-end template of a restore, slot 2 the start or
  // page-read template. Empty and unused slots are skipped.
  localparam int unsigned SlotCount = 3;
  localparam int unsigned SlotBits = 2;
  localparam logic [SlotBits-1:0] SlotChange = 2'd0;
  localparam logic [SlotBits-1:0] SlotEnd = 2'd1;
  localparam logic [SlotBits-1:0] SlotMain = 2'd2;
  localparam int unsigned WatchdogBits = 32;
  localparam logic [TemplateIndexBits-1:0] WalkLimit = TemplateIndexBits'(TemplateDepth - 1);

  typedef struct packed {
    logic                         present;
    logic [TemplateIndexBits-1:0] start;
    logic [TargetBits-1:0]        target;
    logic                         restore;
    logic                         change;
  } slot_t;

  typedef struct packed {
    logic change;
    logic restore;
    logic restore_last;
    logic request_last;
  } entry_flags_t;

  typedef struct packed {
    logic                      valid;
    logic [TargetBits-1:0]     target;
    cell_mode_e                mode;
    logic [LevelEntryBits-1:0] level_entry;
  } pending_t;

  // Slot 3 does not exist and reads as the main slot
  function automatic slot_t slot_pick(input slot_t [SlotCount-1:0] slots,
                                      input logic [SlotBits-1:0] index);
    case (index)
      SlotChange: return slots[SlotChange];
      SlotEnd:    return slots[SlotEnd];
      default:    return slots[SlotMain];
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Tables
  // Polarity and offset limits are read by the sweep controller only
  // verilator lint_off UNUSEDSIGNAL
  level_entry_t                                                setup_level_entry;
  level_entry_t                                                job_level_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic         [   LevelEntryBits-1:0]                        setup_level_select;
  mode_entry_t  [        ModeCount-1:0]                        mode_table;
  logic         [        SlotCount-1:0][TemplateIndexBits-1:0] setup_slot_start;
  logic         [        SlotCount-1:0]                        setup_slot_stop;
  tpl_entry_t                                                  walk_entry;
  logic         [TemplateIndexBits-1:0]                        walk_next_index;
  logic                                                        walk_next_stop;

  // Request setup
  logic                                                        op_start;
  logic                                                        op_read;
  logic                                                        op_end;
  logic                                                        req_accept;
  logic         [TemplateIndexBits-1:0]                        start_template;
  cell_mode_e                                                  end_mode;
  logic         [TemplateIndexBits-1:0]                        end_template;
  logic         [       TargetBits-1:0]                        restore_target;
  logic         [        SlotCount-1:0]                        slot_used;
  slot_t        [        SlotCount-1:0]                        slot_d;
  logic                                                        setup_any;
  logic         [         SlotBits-1:0]                        setup_first;
  logic                                                        setup_restore_empty;
  logic signed  [        LevelBits-1:0]                        setup_offset;
  logic         [                  7:0]                        setup_offset_byte;
  logic         [                  7:0]                        setup_main_byte;

  // Request state
  slot_t        [        SlotCount-1:0]                        slot_q;
  logic         [                  7:0]                        offset_byte_q;
  logic         [                  7:0]                        main_byte_q;
  logic         [          RowBits-1:0]                        row_q;
  logic         [       ColumnBits-1:0]                        column_q;
  logic         [    BeatIndexBits-1:0]                        page_beats_q;
  logic         [       TargetBits-1:0]                        req_target_q;
  cell_mode_e                                                  req_mode_q;
  logic         [   LevelEntryBits-1:0]                        req_level_entry_q;
  read_ctx_t                                                   ctx_q;
  logic                                                        ctx_settled_q;
  logic                                                        idle_d;
  logic                                                        idle_q;
  logic                                                        ready_q;
  logic                                                        busy_q;

  // Walker
  logic                                                        walk_active_q;
  logic         [         SlotBits-1:0]                        walk_slot_q;
  logic         [TemplateIndexBits-1:0]                        walk_index_q;
  logic         [TemplateIndexBits-1:0]                        walk_count_q;
  logic                                                        walk_is_dout;
  logic                                                        walk_dout_allowed;
  logic                                                        walk_slot_last;
  logic                                                        walk_more;
  logic         [         SlotBits-1:0]                        walk_next_slot;
  logic                                                        walk_later_restore;
  logic         [       TargetBits-1:0]                        walk_target;
  logic                                                        walk_restore;
  logic                                                        walk_change;
  logic                                                        walk_load;
  phy_entry_t                                                  walk_phy_entry;
  entry_flags_t                                                walk_flags;
  logic         [                  7:0]                        row_byte;
  logic         [                  7:0]                        column_byte;

  // Output
  logic                                                        out_valid_q;
  phy_entry_t                                                  out_entry_q;
  entry_flags_t                                                out_flags_q;
  logic                                                        out_free;
  logic                                                        out_is_dout;
  logic                                                        out_fire;
  logic                                                        flush_q;
  logic                                                        dout_hold_q;
  pending_t                                                    pending_q;

  // Watchdog
  logic         [     WatchdogBits-1:0]                        watchdog_count_q;
  logic         [     WatchdogBits-1:0]                        watchdog_count_base;
  logic         [     WatchdogBits-1:0]                        watchdog_count_inc;
  logic                                                        watchdog_fired_q;
  logic                                                        watchdog_fired;
  logic                                                        watchdog_stall;
  logic                                                        watchdog_clear;
  logic                                                        watchdog_expire;
  logic                                                        timeout_q;
  logic                                                        timeout_pulse;
  logic                                                        restore_timeout_q;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  ryg_feature_table #(
      .SlotCount(SlotCount)
  ) u_table (
      .clk                  (clk),
      .rst_n                (rst_n),
      .table_write_valid    (regs_seq_table_write_valid),
      .table_write          (regs_seq_table_write),
      .table_read_valid     (regs_seq_table_read_valid),
      .table_read           (regs_seq_table_read),
      .table_read_data_valid(seq_regs_table_read_data_valid),
      .table_read_data      (seq_regs_table_read_data),
      .sweep_level_select   (sweep_seq_level_select),
      .sweep_level_entry    (seq_sweep_level_entry),
      .setup_level_select   (setup_level_select),
      .setup_level_entry    (setup_level_entry),
      .job_level_select     (sweep_seq_req.level_entry),
      .job_level_entry      (job_level_entry),
      .mode_table           (mode_table),
      .slot_index           (setup_slot_start),
      .slot_stop            (setup_slot_stop),
      .walk_index           (walk_index_q),
      .walk_entry           (walk_entry),
      .lookahead_index      (walk_next_index),
      .lookahead_stop       (walk_next_stop)
  );

  // ---------------------------------------------------------------------------
  // Request setup
  // ---------------------------------------------------------------------------
  assign op_start = (sweep_seq_req.op == SeqOpStart);
  assign op_read = (sweep_seq_req.op == SeqOpRead);
  assign op_end = (sweep_seq_req.op == SeqOpEnd);
  assign req_accept = sweep_seq_req_valid && ready_q && !sweep_unit_stop;

  // Level and mode of the templates
  assign setup_level_select = (op_start && pending_q.valid) ? pending_q.level_entry :
      sweep_seq_req.level_entry;
  assign start_template = mode_table[sweep_seq_req.mode].start_start;
  assign end_mode = op_start ? pending_q.mode : sweep_seq_req.mode;
  assign end_template = mode_table[end_mode].end_start;
  assign restore_target = op_start ? pending_q.target : sweep_seq_req.target;

  assign setup_slot_start[SlotChange] = setup_level_entry.change_start;
  assign setup_slot_start[SlotEnd] = end_template;
  assign setup_slot_start[SlotMain] = op_start ? start_template : setup_level_entry.read_start;

  assign slot_used[SlotChange] = (op_start && pending_q.valid) ||
      (op_read && sweep_seq_req.change_level) || op_end;
  assign slot_used[SlotEnd] = (op_start && pending_q.valid) || op_end;
  assign slot_used[SlotMain] = op_start || op_read;

  always_comb begin
    for (int unsigned slot = 0; slot < SlotCount; slot++) begin
      slot_d[slot].present = slot_used[slot] && !setup_slot_stop[slot];
      slot_d[slot].start   = setup_slot_start[slot];
    end
    slot_d[SlotChange].target  = restore_target;
    slot_d[SlotChange].restore = !op_read;
    slot_d[SlotChange].change  = op_read;
    slot_d[SlotEnd].target     = restore_target;
    slot_d[SlotEnd].restore    = 1'b1;
    slot_d[SlotEnd].change     = 1'b0;
    slot_d[SlotMain].target    = sweep_seq_req.target;
    slot_d[SlotMain].restore   = 1'b0;
    slot_d[SlotMain].change    = 1'b0;
  end

  assign setup_any = slot_d[SlotChange].present || slot_d[SlotEnd].present ||
      slot_d[SlotMain].present;
  assign setup_first = slot_d[SlotChange].present ? SlotChange :
      (slot_d[SlotEnd].present ? SlotEnd : SlotMain);

  // A restore whose templates are both empty clears the pending restore at once
  assign setup_restore_empty = slot_used[SlotEnd] && !slot_d[SlotChange].present &&
      !slot_d[SlotEnd].present;

  // Offset bytes, zero offset outside a read
  // The change and end slots take the byte of the level that they change or
  // restore, and the main slot that of the job's own level. The two differ for
  // the start template behind a pending restore.
  assign setup_offset = op_read ? sweep_seq_req.level : LevelBits'(0);

  ryg_offset_encode u_encode (
      .offset     (setup_offset),
      .encoding   (setup_level_entry.encoding),
      .field_width(setup_level_entry.field_width),
      .bit_pos    (setup_level_entry.bit_pos),
      .const_bits (setup_level_entry.const_bits),
      .offset_byte(setup_offset_byte)
  );

  ryg_offset_encode u_encode_main (
      .offset     (setup_offset),
      .encoding   (job_level_entry.encoding),
      .field_width(job_level_entry.field_width),
      .bit_pos    (job_level_entry.bit_pos),
      .const_bits (job_level_entry.const_bits),
      .offset_byte(setup_main_byte)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q            <= '0;
      offset_byte_q     <= '0;
      main_byte_q       <= '0;
      row_q             <= '0;
      column_q          <= '0;
      page_beats_q      <= '0;
      req_target_q      <= '0;
      req_mode_q        <= ModeSlc;
      req_level_entry_q <= '0;
    end else if (req_accept) begin
      slot_q            <= slot_d;
      offset_byte_q     <= setup_offset_byte;
      main_byte_q       <= setup_main_byte;
      row_q             <= sweep_seq_req.row;
      column_q          <= sweep_seq_req.column;
      page_beats_q      <= sweep_seq_req.ctx.page_beats;
      req_target_q      <= sweep_seq_req.target;
      req_mode_q        <= sweep_seq_req.mode;
      req_level_entry_q <= sweep_seq_req.level_entry;
    end
  end

  // Read context for the delta engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else if (req_accept && op_read) begin
      ctx_q <= sweep_seq_req.ctx;
    end
  end

  // Credit seen in the cycle after acceptance still belongs to the previous
  // context, so a DOUT waits until the second cycle after acceptance.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_settled_q <= 1'b0;
    end else begin
      ctx_settled_q <= !req_accept;
    end
  end

  // ---------------------------------------------------------------------------
  // Request state
  // ---------------------------------------------------------------------------
  always_comb begin
    idle_d = idle_q;
    if (sweep_unit_stop) begin
      idle_d = 1'b1;
    end else if (req_accept) begin
      idle_d = !setup_any;
    end else if (out_fire && out_flags_q.request_last) begin
      idle_d = 1'b1;
    end
  end

  // Ready rises on the first clock after reset, idle is high throughout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q  <= 1'b1;
      ready_q <= 1'b0;
      busy_q  <= 1'b0;
    end else begin
      idle_q  <= idle_d;
      ready_q <= idle_d;
      busy_q  <= !idle_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Template walker
  // ---------------------------------------------------------------------------
  // The walker always points at an entry to emit. It looks one entry ahead so
  // that the end of a template costs no cycle.
  assign walk_next_index = walk_index_q + 1'b1;
  assign walk_slot_last  = walk_next_stop || (walk_count_q == WalkLimit);

  always_comb begin
    case (walk_slot_q)
      SlotChange: begin
        walk_more      = slot_q[SlotEnd].present || slot_q[SlotMain].present;
        walk_next_slot = slot_q[SlotEnd].present ? SlotEnd : SlotMain;
      end
      SlotEnd: begin
        walk_more      = slot_q[SlotMain].present;
        walk_next_slot = SlotMain;
      end
      default: begin
        walk_more      = 1'b0;
        walk_next_slot = SlotMain;
      end
    endcase
  end

  assign walk_target = slot_pick(slot_q, walk_slot_q).target;
  assign walk_restore = slot_pick(slot_q, walk_slot_q).restore;
  assign walk_change = slot_pick(slot_q, walk_slot_q).change;
  assign walk_later_restore = (walk_slot_q == SlotChange) && slot_q[SlotEnd].present;

  // DOUT gating
  // A presented DOUT owns the credit, so a DOUT right behind it waits for the
  // credit to rise again after the transfer.
  assign walk_is_dout = (walk_entry.kind == TplDout);
  assign out_is_dout = out_valid_q && (out_entry_q.kind == PhyDout);
  assign walk_dout_allowed = dlt_seq_credit && ctx_settled_q && !out_is_dout;
  assign out_free = !out_valid_q || phy_cmd_ready;
  assign walk_load = walk_active_q && out_free && (!walk_is_dout || walk_dout_allowed) &&
      !sweep_unit_stop;

  // Entry translation
  always_comb begin
    case (walk_entry.arg[1:0])
      2'd0:    row_byte = row_q[7:0];
      2'd1:    row_byte = row_q[15:8];
      2'd2:    row_byte = row_q[23:16];
      default: row_byte = '0;
    endcase
  end

  assign column_byte = walk_entry.arg[0] ? column_q[15:8] : column_q[7:0];

  always_comb begin
    walk_phy_entry.target = walk_target;
    case (walk_entry.kind)
      TplCmd: begin
        walk_phy_entry.kind = PhyCmd;
        walk_phy_entry.arg  = 16'(walk_entry.arg[7:0]);
      end
      TplAddr: begin
        walk_phy_entry.kind = PhyAddr;
        walk_phy_entry.arg  = 16'(walk_entry.arg[7:0]);
      end
      TplAddrCol: begin
        walk_phy_entry.kind = PhyAddr;
        walk_phy_entry.arg  = 16'(column_byte);
      end
      TplAddrRow: begin
        walk_phy_entry.kind = PhyAddr;
        walk_phy_entry.arg  = 16'(row_byte);
      end
      TplDin: begin
        walk_phy_entry.kind = PhyDin;
        walk_phy_entry.arg  = 16'(walk_entry.arg[7:0]);
      end
      TplDinOffset: begin
        walk_phy_entry.kind = PhyDin;
        walk_phy_entry.arg  = 16'((walk_slot_q == SlotMain) ? main_byte_q : offset_byte_q);
      end
      TplWaitRb: begin
        walk_phy_entry.kind = PhyWaitRb;
        walk_phy_entry.arg  = '0;
      end
      TplTiming: begin
        walk_phy_entry.kind = PhyTiming;
        walk_phy_entry.arg  = 16'(walk_entry.arg);
      end
      TplDout: begin
        walk_phy_entry.kind = PhyDout;
        walk_phy_entry.arg  = 16'(page_beats_q);
      end
      // The walker never stops on END or a reserved kind
      TplWait, TplEnd: begin
        walk_phy_entry.kind = PhyWait;
        walk_phy_entry.arg  = 16'(walk_entry.arg);
      end
      default: begin
        walk_phy_entry.kind = PhyWait;
        walk_phy_entry.arg  = 16'(walk_entry.arg);
      end
    endcase
  end

  always_comb begin
    walk_flags.change       = walk_change;
    walk_flags.restore      = walk_restore;
    walk_flags.restore_last = walk_slot_last && walk_restore && !walk_later_restore;
    walk_flags.request_last = walk_slot_last && !walk_more;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_slot_q   <= SlotChange;
      walk_index_q  <= '0;
      walk_count_q  <= '0;
    end else if (sweep_unit_stop) begin
      walk_active_q <= 1'b0;
    end else if (req_accept) begin
      walk_active_q <= setup_any;
      walk_slot_q   <= setup_first;
      walk_index_q  <= slot_pick(slot_d, setup_first).start;
      walk_count_q  <= '0;
    end else if (walk_load) begin
      if (!walk_slot_last) begin
        walk_index_q <= walk_next_index;
        walk_count_q <= walk_count_q + 1'b1;
      end else if (walk_more) begin
        walk_slot_q  <= walk_next_slot;
        walk_index_q <= slot_pick(slot_q, walk_next_slot).start;
        walk_count_q <= '0;
      end else begin
        walk_active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PHY entry output
  // ---------------------------------------------------------------------------
  assign out_fire = out_valid_q && phy_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_entry_q <= '0;
      out_flags_q <= '0;
    end else if (sweep_unit_stop) begin
      out_valid_q <= 1'b0;
    end else if (walk_load) begin
      out_valid_q <= 1'b1;
      out_entry_q <= walk_phy_entry;
      out_flags_q <= walk_flags;
    end else if (out_fire) begin
      out_valid_q <= 1'b0;
    end
  end

  // Flush is high in reset and for one cycle after a stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b1;
    end else begin
      flush_q <= sweep_unit_stop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dout_hold_q <= 1'b0;
    end else begin
      dout_hold_q <= walk_active_q && out_free && walk_is_dout && !walk_dout_allowed &&
          !sweep_unit_stop;
    end
  end

  assign phy_cmd_valid      = out_valid_q;
  assign phy_cmd_entry      = out_entry_q;
  assign phy_flush          = flush_q;

  // A DOUT taken in the cycle of a stop is cancelled by the flush, so the
  // delta engine is not told about it.
  assign seq_dlt_dout_start = out_fire && out_is_dout && !sweep_unit_stop;
  assign seq_dlt_ctx        = ctx_q;

  // ---------------------------------------------------------------------------
  // Pending restore
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (regs_seq_restore_discard) begin
      pending_q.valid <= 1'b0;
    end else if (req_accept && setup_restore_empty) begin
      pending_q.valid <= 1'b0;
    end else if (out_fire && out_flags_q.restore_last) begin
      pending_q.valid <= 1'b0;
    end else if (out_fire && out_flags_q.change) begin
      pending_q.valid       <= 1'b1;
      pending_q.target      <= req_target_q;
      pending_q.mode        <= req_mode_q;
      pending_q.level_entry <= req_level_entry_q;
    end
  end

  assign seq_regs_restore_pending = pending_q.valid;

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  // The delta engine's beat strobe comes in the cycle after its beat, so a
  // burst cycle is counted as stalled at once and taken back when the strobe
  // shows that a beat arrived in it.
  assign watchdog_stall = (out_valid_q && !phy_cmd_ready) || dlt_seq_burst_busy;
  assign watchdog_clear = sweep_unit_stop || out_fire || (regs_seq_watchdog == '0);
  assign watchdog_count_base = dlt_seq_beat ? '0 : watchdog_count_q;
  assign watchdog_fired = watchdog_fired_q && !dlt_seq_beat;
  assign watchdog_count_inc = (watchdog_count_base == '1) ? watchdog_count_base :
      watchdog_count_base + 1'b1;
  assign watchdog_expire = watchdog_stall && !watchdog_clear && !watchdog_fired &&
      (watchdog_count_inc >= regs_seq_watchdog);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_count_q <= '0;
      watchdog_fired_q <= 1'b0;
    end else if (watchdog_clear) begin
      watchdog_count_q <= '0;
      watchdog_fired_q <= 1'b0;
    end else if (watchdog_stall || dlt_seq_beat) begin
      watchdog_count_q <= watchdog_stall ? watchdog_count_inc : '0;
      watchdog_fired_q <= watchdog_fired || watchdog_expire;
    end
  end

  // A stalled burst is the job's own, even while a restore entry waits behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q         <= 1'b0;
      restore_timeout_q <= 1'b0;
    end else begin
      timeout_q         <= watchdog_expire && (dlt_seq_burst_busy || !out_flags_q.restore);
      restore_timeout_q <= watchdog_expire && !dlt_seq_burst_busy && out_flags_q.restore;
    end
  end

  // An expiry in a cycle that had a beat was none. Only a job timeout can meet
  // one, because a restore timeout needs an idle burst.
  assign timeout_pulse             = timeout_q && !dlt_seq_beat;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign seq_sweep_req_ready       = ready_q;
  assign seq_sweep_idle            = idle_q;
  assign seq_sweep_timeout         = timeout_pulse;
  assign seq_sweep_restore_timeout = restore_timeout_q;
  assign seq_regs_busy             = busy_q;
  assign seq_regs_dout_hold        = dout_hold_q;

endmodule
