// =============================================================================
// ryg_rrs_cmd.sv
// Command walker from template jobs to PHY entries
// =============================================================================

module ryg_rrs_cmd
  import ryg_pkg::*;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tables
    // Only the watchdog and the encoding fields of the level table are read
    // verilator lint_off UNUSEDSIGNAL
    input  rrs_cfg_t                             regs_cfg,
    input  level_entry_t [     LevelEntries-1:0] regs_level_table,
    // verilator lint_on UNUSEDSIGNAL
    output logic         [TemplateIndexBits-1:0] cmd_regs_tpl_index,
    input  logic         [                 15:0] regs_cmd_tpl_entry,

    // Level unit
    input  logic     levels_cmd_job_valid,
    output logic     cmd_levels_job_ready,
    input  rrs_job_t levels_cmd_job,

    // Scheduler
    input  logic         sched_cmd_flush,
    output logic         cmd_sched_op_done_valid,
    output rrs_op_done_t cmd_sched_op_done,
    output logic         cmd_sched_timeout_valid,
    output rrs_timeout_t cmd_sched_timeout,

    // PHY
    output logic       phy_cmd_valid,
    input  logic       phy_cmd_ready,
    output phy_entry_t phy_cmd_entry,
    output logic       phy_flush,
    input  logic       phy_data_valid,

    // Data path
    output logic      cmd_data_dout_valid,
    input  logic      data_cmd_dout_pop,
    output rrs_dout_t cmd_data_dout,
    output logic      cmd_data_flush
);

  localparam int unsigned ByteBits = 8;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountBits = 2;
  localparam int unsigned DoutBits = $bits(rrs_dout_t);
  localparam logic [TemplateIndexBits-1:0] WalkLimit = TemplateIndexBits'(TemplateDepth - 1);
  localparam int unsigned LevelSlots = 2 ** LevelEntryBits;
  localparam int unsigned OffsetSlots = 2 ** ModeLevelBits;
  localparam int unsigned SlotCountBits = 3;

  typedef struct packed {
    logic [3:0]                 kind;
    logic [TemplateArgBits-1:0] arg;
  } tpl_word_t;

  // One PHY entry with what its transfer reports
  typedef struct packed {
    phy_entry_t   entry;
    rrs_dout_t    dout;
    logic         is_dout;
    logic         done;
    rrs_op_done_t done_info;
  } out_slot_t;

  // ---------------------------------------------------------------------------
  // Level table position of a mode's levels
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Job intake
  logic                                                job_take;
  logic                                                next_valid_q;
  rrs_job_t                                            next_job_q;
  logic                                                flush_q;

  // Walker
  logic                                                walk_active_q;
  rrs_job_t                                            walk_job_q;
  logic         [TemplateIndexBits-1:0]                walk_index_q;
  logic         [TemplateIndexBits-1:0]                walk_count_q;
  tpl_word_t                                           walk_tpl;
  logic                                                walk_job_dout;
  logic                                                walk_is_dout;
  logic                                                walk_end;
  logic                                                walk_missing_dout;
  logic                                                walk_terminal;
  logic                                                walk_done;
  logic                                                walk_move;
  logic                                                walk_free;
  logic                                                walk_load;
  rrs_job_t                                            walk_load_job;
  logic                                                next_load;

  // Decode stage
  logic                                                dec_valid_s1;
  tpl_word_t                                           dec_tpl_s1;
  // The start and skip fields are spent by the walker
  // verilator lint_off UNUSEDSIGNAL
  rrs_job_t                                            dec_job_s1;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                dec_end_s1;
  logic                                                dec_terminal_s1;
  logic                                                dec_free;
  logic                                                dec_is_dout;
  logic                                                dec_issue;
  logic                                                dec_end_leave;
  logic                                                dec_leave;
  logic                                                dec_end_last;
  logic                                                youngest_done;
  logic                                                absorb_out;
  logic                                                absorb_skid;
  logic         [    ModeLevelBits-1:0]                dec_level;
  logic                                                dec_level_valid;
  logic         [   LevelEntryBits-1:0]                dec_level_index;
  level_entry_t [       LevelSlots-1:0]                level_table_padded;
  logic         [      OffsetSlots-1:0][LevelBits-1:0] offsets_padded;
  // verilator lint_off UNUSEDSIGNAL
  level_entry_t                                        dec_level_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic signed  [        LevelBits-1:0]                dec_offset;
  logic         [         ByteBits-1:0]                dec_offset_byte;
  logic         [         ByteBits-1:0]                dec_din_byte;
  logic         [         ByteBits-1:0]                dec_row_byte;
  logic         [         ByteBits-1:0]                dec_column_byte;
  phy_entry_t                                          dec_entry;
  rrs_dout_t                                           dec_dout;
  rrs_op_done_t                                        dec_done;
  out_slot_t                                           dec_slot;

  // Output stage
  logic                                                out_valid_q;
  out_slot_t                                           out_q;
  logic                                                skid_valid_q;
  out_slot_t                                           skid_q;
  out_slot_t                                           skid_held;
  logic                                                out_fire;
  logic                                                out_take_skid;
  logic                                                out_take_dec;
  logic                                                skid_take_dec;
  logic         [    SlotCountBits-1:0]                douts_held;

  // Completion of operations
  logic                                                done_from_out;
  logic                                                done_from_end;
  logic                                                done_event;
  logic                                                done_valid_q;
  rrs_op_done_t                                        done_info_q;

  // DOUT queue
  logic                                                queue_push;
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                                                queue_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic         [   QueueCountBits-1:0]                queue_count;
  logic         [         DoutBits-1:0]                queue_head;
  logic                                                queue_busy;
  logic                                                dout_room;

  // Watchdog
  logic         [        TimerBits-1:0]                watchdog_count_q;
  logic         [        TimerBits-1:0]                watchdog_count_inc;
  logic                                                watchdog_fired_q;
  logic                                                watchdog_reach;
  logic                                                watchdog_stall;
  logic                                                watchdog_restart;
  logic                                                watchdog_expire;
  logic                                                timeout_valid_q;
  rrs_timeout_t                                        timeout_q;

  // ---------------------------------------------------------------------------
  // Job intake
  // ---------------------------------------------------------------------------
  // No job is taken from the flush request to the end of the flush cycle,
  // which includes the first cycle after reset.
  assign cmd_levels_job_ready = !next_valid_q && !flush_q && !sched_cmd_flush;
  assign job_take = levels_cmd_job_valid && cmd_levels_job_ready;

  // A job taken while the walker is busy waits in the spare slot
  assign walk_load = walk_free && (next_valid_q || job_take) && !sched_cmd_flush;
  assign walk_load_job = next_valid_q ? next_job_q : levels_cmd_job;
  assign next_load = job_take && !walk_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (sched_cmd_flush) begin
      next_valid_q <= 1'b0;
    end else if (next_load) begin
      next_valid_q <= 1'b1;
    end else if (walk_load) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_job_q <= '0;
    end else if (next_load) begin
      next_job_q <= levels_cmd_job;
    end
  end

  // Flush is high in reset and for one cycle after each request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b1;
    end else begin
      flush_q <= sched_cmd_flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Template walker
  // ---------------------------------------------------------------------------
  assign cmd_regs_tpl_index = walk_index_q;
  assign walk_tpl = regs_cmd_tpl_entry;

  // End of template
  // A DOUT ends a level-change or array-read template, and is the last entry
  // of a poll or data-out template. A template with no END stops after 128
  // entries.
  assign walk_job_dout = (walk_job_q.kind == JobPoll) || (walk_job_q.kind == JobDataOut);
  assign walk_is_dout = (walk_tpl.kind == RtDout);
  assign walk_end = walk_job_q.skip || (walk_tpl.kind == RtEnd) || (walk_tpl.kind > RtDinLevel) ||
      (walk_is_dout && !walk_job_dout);
  assign walk_terminal = !walk_end && (walk_is_dout || (walk_count_q == WalkLimit));
  assign walk_done = walk_end || walk_terminal;

  assign walk_move = walk_active_q && dec_free;
  assign walk_free = !walk_active_q || (walk_move && walk_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_index_q  <= '0;
      walk_count_q  <= '0;
    end else if (sched_cmd_flush) begin
      walk_active_q <= 1'b0;
    end else if (walk_load) begin
      walk_active_q <= 1'b1;
      walk_index_q  <= walk_load_job.start;
      walk_count_q  <= '0;
    end else if (walk_move) begin
      if (walk_done) begin
        walk_active_q <= 1'b0;
      end else begin
        walk_index_q <= walk_index_q + 1'b1;
        walk_count_q <= walk_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_job_q <= '0;
    end else if (walk_load) begin
      walk_job_q <= walk_load_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Decode stage
  // ---------------------------------------------------------------------------
  // Issue depends on the skid slot and not on the PHY ready, which then
  // reaches no further than the output stage. An END marks the youngest entry
  // ahead of it as the operation's last, or completes the operation when
  // nothing is ahead.
  assign dec_is_dout = (dec_tpl_s1.kind == RtDout);
  assign dec_issue = dec_valid_s1 && !dec_end_s1 && !skid_valid_q && (!dec_is_dout || dout_room);
  assign youngest_done = skid_valid_q ? skid_q.done : (out_valid_q && out_q.done);
  assign dec_end_leave = !(dec_job_s1.last && youngest_done);
  assign dec_leave = dec_issue || (dec_valid_s1 && dec_end_s1 && dec_end_leave);
  assign dec_free = !dec_valid_s1 || dec_leave;
  assign dec_end_last = dec_valid_s1 && dec_end_s1 && dec_end_leave && dec_job_s1.last;
  assign absorb_skid = dec_end_last && skid_valid_q;
  assign absorb_out = dec_end_last && !skid_valid_q && out_valid_q && !out_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_s1 <= 1'b0;
    end else if (sched_cmd_flush) begin
      dec_valid_s1 <= 1'b0;
    end else if (walk_move) begin
      dec_valid_s1 <= 1'b1;
    end else if (dec_leave) begin
      dec_valid_s1 <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_tpl_s1      <= '0;
      dec_job_s1      <= '0;
      dec_end_s1      <= 1'b0;
      dec_terminal_s1 <= 1'b0;
    end else if (walk_move) begin
      dec_tpl_s1      <= walk_tpl;
      dec_job_s1      <= walk_job_q;
      dec_end_s1      <= walk_end;
      dec_terminal_s1 <= walk_terminal;
    end
  end

  // Level of a DIN_OFFSET or DIN_LEVEL
  // A level at or above the mode's level count writes a zero byte.
  assign dec_level = (dec_tpl_s1.kind == RtDinLevel) ? dec_tpl_s1.arg[ModeLevelBits-1:0] :
      dec_job_s1.named_level;
  assign dec_level_valid = (dec_level < mode_level_count(dec_job_s1.mode));
  assign dec_level_index = dec_level_valid ? LevelEntryBits'(mode_base(
      dec_job_s1.mode
  )) + LevelEntryBits'(dec_level) : '0;

  // Both tables are padded to a power of two, so every index is in range
  always_comb begin
    level_table_padded                   = '0;
    level_table_padded[LevelEntries-1:0] = regs_level_table;
    offsets_padded                       = '0;
    offsets_padded[ModeLevels-1:0]       = dec_job_s1.offsets;
  end

  assign dec_level_entry = level_table_padded[dec_level_index];
  assign dec_offset = dec_level_valid ? $signed(offsets_padded[dec_level]) : '0;

  ryg_offset_encode u_encode (
      .offset     (dec_offset),
      .encoding   (dec_level_entry.encoding),
      .field_width(dec_level_entry.field_width),
      .bit_pos    (dec_level_entry.bit_pos),
      .const_bits (dec_level_entry.const_bits),
      .offset_byte(dec_offset_byte)
  );

  assign dec_din_byte = dec_level_valid ? dec_offset_byte : '0;

  // Address bytes
  always_comb begin
    case (dec_tpl_s1.arg[1:0])
      2'd0:    dec_row_byte = dec_job_s1.row[7:0];
      2'd1:    dec_row_byte = dec_job_s1.row[15:8];
      2'd2:    dec_row_byte = dec_job_s1.row[23:16];
      default: dec_row_byte = '0;
    endcase
  end

  assign dec_column_byte = dec_tpl_s1.arg[0] ? dec_job_s1.column[15:8] : dec_job_s1.column[7:0];

  // Operation and DOUT records
  always_comb begin
    dec_done.kind = dec_job_s1.op;
    dec_done.ctx  = dec_job_s1.ctx;
    dec_done.die  = dec_job_s1.die;
  end

  always_comb begin
    dec_dout.kind       = dec_job_s1.dout_kind;
    dec_dout.soft_index = dec_job_s1.soft_index;
    dec_dout.ctx        = dec_job_s1.ctx;
    dec_dout.die        = dec_job_s1.die;
    dec_dout.beats      = (dec_job_s1.kind == JobPoll) ? CwBeatBits'(1) : dec_job_s1.beats;
    dec_dout.buffer     = dec_job_s1.buffer;
    dec_dout.tag        = dec_job_s1.tag;
    dec_dout.llr_table  = dec_job_s1.llr_table;
  end

  // PHY entry
  always_comb begin
    dec_entry.target = dec_job_s1.die;
    dec_entry.kind   = PhyCmd;
    dec_entry.arg    = '0;
    case (dec_tpl_s1.kind)
      RtCmd: begin
        dec_entry.kind = PhyCmd;
        dec_entry.arg  = 16'(dec_tpl_s1.arg[7:0]);
      end
      RtAddr: begin
        dec_entry.kind = PhyAddr;
        dec_entry.arg  = 16'(dec_tpl_s1.arg[7:0]);
      end
      RtAddrCol: begin
        dec_entry.kind = PhyAddr;
        dec_entry.arg  = 16'(dec_column_byte);
      end
      RtAddrRow: begin
        dec_entry.kind = PhyAddr;
        dec_entry.arg  = 16'(dec_row_byte);
      end
      RtDin: begin
        dec_entry.kind = PhyDin;
        dec_entry.arg  = 16'(dec_tpl_s1.arg[7:0]);
      end
      RtDinOffset, RtDinLevel: begin
        dec_entry.kind = PhyDin;
        dec_entry.arg  = 16'(dec_din_byte);
      end
      RtWait: begin
        dec_entry.kind = PhyWait;
        dec_entry.arg  = 16'(dec_tpl_s1.arg);
      end
      RtWaitRb: begin
        dec_entry.kind = PhyWaitRb;
        dec_entry.arg  = '0;
      end
      RtTiming: begin
        dec_entry.kind = PhyTiming;
        dec_entry.arg  = 16'(dec_tpl_s1.arg);
      end
      RtDout: begin
        dec_entry.kind = PhyDout;
        dec_entry.arg  = 16'(dec_dout.beats);
      end
      default: begin
        dec_entry.kind = PhyCmd;
        dec_entry.arg  = '0;
      end
    endcase
  end

  always_comb begin
    dec_slot.entry     = dec_entry;
    dec_slot.dout      = dec_dout;
    dec_slot.is_dout   = dec_is_dout;
    dec_slot.done      = dec_terminal_s1 && dec_job_s1.last;
    dec_slot.done_info = dec_done;
  end

  // ---------------------------------------------------------------------------
  // PHY entry output and skid slot
  // ---------------------------------------------------------------------------
  assign out_fire = out_valid_q && phy_cmd_ready;
  assign out_take_skid = out_fire && skid_valid_q;
  assign out_take_dec = dec_issue && (!out_valid_q || out_fire);
  assign skid_take_dec = dec_issue && out_valid_q && !out_fire;

  always_comb begin
    skid_held = skid_q;
    if (absorb_skid) begin
      skid_held.done      = 1'b1;
      skid_held.done_info = dec_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (sched_cmd_flush) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_take_skid || out_take_dec) begin
        out_valid_q <= 1'b1;
      end else if (out_fire) begin
        out_valid_q <= 1'b0;
      end
      if (skid_take_dec) begin
        skid_valid_q <= 1'b1;
      end else if (out_take_skid) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else if (out_take_skid) begin
      out_q <= skid_held;
    end else if (out_take_dec) begin
      out_q <= dec_slot;
    end else if (absorb_out) begin
      out_q.done      <= 1'b1;
      out_q.done_info <= dec_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_q <= '0;
    end else if (skid_take_dec || absorb_skid) begin
      skid_q <= skid_take_dec ? dec_slot : skid_held;
    end
  end

  assign phy_cmd_valid = out_valid_q;
  assign phy_cmd_entry = out_q.entry;
  assign phy_flush = flush_q;
  assign cmd_data_flush = flush_q;

  // ---------------------------------------------------------------------------
  // Operation done
  // ---------------------------------------------------------------------------
  // A transfer in the cycle of a flush request belongs to a cut operation, so
  // it reports nothing.
  assign done_from_out = out_fire && out_q.done;
  assign done_from_end = dec_end_last && !skid_valid_q && (!out_valid_q || out_fire);
  assign done_event = (done_from_out || done_from_end) && !sched_cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_info_q <= '0;
    end else if (done_event) begin
      done_info_q <= done_from_out ? out_q.done_info : dec_done;
    end
  end

  assign cmd_sched_op_done_valid = done_valid_q;
  assign cmd_sched_op_done = done_info_q;

  // ---------------------------------------------------------------------------
  // DOUT queue
  // ---------------------------------------------------------------------------
  // A DOUT is issued only while the queue has room for it and for a DOUT in
  // the output register, so a presented DOUT never meets a full queue. The
  // skid slot needs no count because nothing is issued while it holds an
  // entry.
  assign queue_push = out_fire && out_q.is_dout && !sched_cmd_flush;
  assign queue_busy = (queue_count != '0);
  assign douts_held = SlotCountBits'(queue_count) + SlotCountBits'(out_valid_q && out_q.is_dout);
  assign dout_room = (douts_held < SlotCountBits'(QueueDepth));

  ryg_fifo #(
      .Width(DoutBits),
      .Depth(QueueDepth)
  ) u_dout_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (sched_cmd_flush),
      .push_valid(queue_push),
      .push_ready(queue_push_ready),
      .push_data (out_q.dout),
      .pop_valid (cmd_data_dout_valid),
      .pop_ready (data_cmd_dout_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  assign cmd_data_dout = rrs_dout_t'(queue_head);

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  assign watchdog_stall = (out_valid_q && !phy_cmd_ready) || (queue_busy && !phy_data_valid);
  assign watchdog_restart = out_fire || phy_data_valid;
  assign watchdog_count_inc = (watchdog_count_q == '1) ? watchdog_count_q : watchdog_count_q + 1'b1;
  assign watchdog_reach = (regs_cfg.watchdog != '0) && (watchdog_count_inc >= regs_cfg.watchdog);
  assign watchdog_expire = watchdog_stall && !watchdog_restart && watchdog_reach &&
      !watchdog_fired_q && !sched_cmd_flush && !flush_q;

  // One expiry per flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_count_q <= '0;
      watchdog_fired_q <= 1'b0;
    end else if (sched_cmd_flush || flush_q) begin
      watchdog_count_q <= '0;
      watchdog_fired_q <= 1'b0;
    end else if (watchdog_restart) begin
      watchdog_count_q <= '0;
    end else if (watchdog_stall) begin
      watchdog_count_q <= watchdog_count_inc;
      if (watchdog_expire) begin
        watchdog_fired_q <= 1'b1;
      end
    end
  end

  // A poll or data-out template that ends without its DOUT would leave the
  // scheduler waiting for a burst, so it is reported at once as a timeout.
  assign walk_missing_dout = walk_move && walk_done && walk_job_dout && !walk_job_q.skip &&
      !walk_is_dout &&
      !sched_cmd_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_valid_q <= 1'b0;
    end else begin
      timeout_valid_q <= watchdog_expire || walk_missing_dout;
    end
  end

  // The outstanding burst is blamed ahead of a presented entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_q <= '0;
    end else if (watchdog_expire) begin
      timeout_q.burst <= queue_busy;
      timeout_q.ctx   <= queue_busy ? cmd_data_dout.ctx : out_q.dout.ctx;
      timeout_q.die   <= queue_busy ? cmd_data_dout.die : out_q.entry.target;
    end else if (walk_missing_dout) begin
      timeout_q.burst <= 1'b0;
      timeout_q.ctx   <= walk_job_q.ctx;
      timeout_q.die   <= walk_job_q.die;
    end
  end

  assign cmd_sched_timeout_valid = timeout_valid_q;
  assign cmd_sched_timeout       = timeout_q;

endmodule
