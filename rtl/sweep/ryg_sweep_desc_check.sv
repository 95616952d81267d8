// =============================================================================
// ryg_sweep_desc_check.sv
// Descriptor checks and per-job products
// =============================================================================

module ryg_sweep_desc_check
  import ryg_pkg::*;
#(
    parameter  int unsigned PageBlockBits = 20,
    localparam int unsigned TargetSumBits = BisectTargetBits + RepeatBits
) (
    input logic clk,
    input logic rst_n,

    input logic         check_start,
    // The check reads only the fields it tests
    // verilator lint_off UNUSEDSIGNAL
    input desc_t        desc,
    input level_entry_t level_entry,
    // verilator lint_on UNUSEDSIGNAL

    output logic                     check_done,
    output logic                     check_invalid,
    output logic [ReadIndexBits-1:0] slots_repeat,
    output logic [TargetSumBits-1:0] target_repeat,
    output logic [PageBlockBits-1:0] page_block_bytes
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned MulSteps = LevelBits;
  localparam int unsigned StepCountBits = $clog2(MulSteps + 1);
  localparam logic [StepCountBits-1:0] MulLast = StepCountBits'(1'b1);
  localparam int unsigned SpanBits = LevelCountBits + LevelBits;
  localparam int unsigned SlotsBits = LevelCountBits + RepeatBits;
  localparam int unsigned EndBits = SpanBits + 2;
  localparam int unsigned WindowEndBits = BeatIndexBits + 1;

  localparam logic [LevelCountBits-1:0] BisectSlots = LevelCountBits'(BisectLevelSlots);
  localparam logic [LevelCountBits-1:0] LevelCountMax = LevelCountBits'(BinCount);
  localparam logic [RepeatBits-1:0] RepeatMax = RepeatBits'(16);
  localparam logic [BeatIndexBits-1:0] PageBeatsLimit = BeatIndexBits'(PageBeatsMax);
  localparam logic [WindowEndBits-1:0] WindowSpan = WindowEndBits'(WindowBeats);
  localparam logic [PageBlockBits-1:0] WindowBlockBytes = PageBlockBits'(WindowDumpBytes);
  localparam logic signed [EndBits-1:0] OffsetLow = -EndBits'(128);
  localparam logic signed [EndBits-1:0] OffsetHigh = EndBits'(127);
  localparam int unsigned RecordShift = $clog2(ReadRecordBytes);

  // ---------------------------------------------------------------------------
  // Level count of each cell mode
  // ---------------------------------------------------------------------------
  function automatic logic [3:0] mode_levels(cell_mode_e mode);
    case (mode)
      ModeSlc: mode_levels = 4'd1;
      ModeMlc: mode_levels = 4'd3;
      ModeTlc: mode_levels = 4'd7;
      ModeQlc: mode_levels = 4'd15;
      default: mode_levels = 4'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Shift-add multipliers
  // ---------------------------------------------------------------------------
  // Three products share one schedule: (levels - 1) * step for the last
  // offset, slots * repeat for the page block and bisect_target * repeat.
  logic                      mul_busy_q;
  logic [ StepCountBits-1:0] mul_count_q;
  logic                      decide_q;
  logic [      SpanBits-1:0] span_mcand_q;
  logic [      SpanBits-1:0] span_acc_q;
  logic [     LevelBits-1:0] step_bits_q;
  logic [     SlotsBits-1:0] slots_mcand_q;
  logic [     SlotsBits-1:0] slots_acc_q;
  logic [ TargetSumBits-1:0] target_mcand_q;
  logic [ TargetSumBits-1:0] target_acc_q;
  logic [    RepeatBits-1:0] repeat_bits_q;
  logic [LevelCountBits-1:0] slots;

  assign slots = (desc.order == OrderBisecting) ? BisectSlots : desc.level_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_busy_q  <= 1'b0;
      mul_count_q <= '0;
      decide_q    <= 1'b0;
    end else begin
      decide_q <= mul_busy_q && (mul_count_q == MulLast);
      if (check_start) begin
        mul_busy_q  <= 1'b1;
        mul_count_q <= StepCountBits'(MulSteps);
      end else if (mul_busy_q) begin
        mul_count_q <= mul_count_q - 1'b1;
        if (mul_count_q == MulLast) begin
          mul_busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_start) begin
      span_mcand_q   <= SpanBits'(desc.level_count - 1'b1);
      span_acc_q     <= '0;
      step_bits_q    <= desc.step;
      slots_mcand_q  <= SlotsBits'(slots);
      slots_acc_q    <= '0;
      target_mcand_q <= TargetSumBits'(desc.bisect_target);
      target_acc_q   <= '0;
      repeat_bits_q  <= desc.repeat_count;
    end else if (mul_busy_q) begin
      if (step_bits_q[0]) begin
        span_acc_q <= span_acc_q + span_mcand_q;
      end
      if (repeat_bits_q[0]) begin
        slots_acc_q  <= slots_acc_q + slots_mcand_q;
        target_acc_q <= target_acc_q + target_mcand_q;
      end
      span_mcand_q   <= span_mcand_q << 1;
      slots_mcand_q  <= slots_mcand_q << 1;
      target_mcand_q <= target_mcand_q << 1;
      step_bits_q    <= step_bits_q >> 1;
      repeat_bits_q  <= repeat_bits_q >> 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks of the descriptor
  // ---------------------------------------------------------------------------
  logic                            histogram_order;
  logic                            bisect_order;
  logic signed [      EndBits-1:0] start_wide;
  logic signed [      EndBits-1:0] min_wide;
  logic signed [      EndBits-1:0] max_wide;
  logic signed [      EndBits-1:0] span_wide;
  logic signed [      EndBits-1:0] last_wide;
  logic        [WindowEndBits-1:0] window_end;
  logic                            level_ok;
  logic                            order_ok;
  logic                            counts_ok;
  logic                            start_ok;
  logic                            last_ok;
  logic                            range_ok;
  logic                            window_ok;
  logic                            llr_ok;
  logic                            bisect_ok;
  logic                            align_ok;
  logic                            desc_ok;

  assign histogram_order = (desc.order == OrderAscending) || (desc.order == OrderDescending);
  assign bisect_order = (desc.order == OrderBisecting);

  assign start_wide = EndBits'(desc.start_offset);
  assign min_wide = EndBits'(level_entry.min_offset);
  assign max_wide = EndBits'(level_entry.max_offset);
  assign span_wide = signed'(EndBits'(span_acc_q));
  assign last_wide = (desc.order == OrderDescending) ? start_wide - span_wide
                                                     : start_wide + span_wide;

  assign level_ok = (desc.level_index < mode_levels(desc.mode));
  assign order_ok = (desc.order != OrderReserved);

  assign counts_ok = (desc.page_count != '0) && (desc.page_beats != '0) &&
                     (desc.level_count != '0) && (desc.repeat_count != '0) &&
                     (desc.step != '0) && (desc.page_beats <= PageBeatsLimit) &&
                     (desc.level_count <= LevelCountMax) && (desc.repeat_count <= RepeatMax);

  assign start_ok = (start_wide >= min_wide) && (start_wide <= max_wide);
  assign last_ok = (last_wide >= min_wide) && (last_wide <= max_wide) &&
                   (last_wide >= OffsetLow) && (last_wide <= OffsetHigh);
  assign range_ok = histogram_order ? (start_ok && last_ok) : start_ok;

  assign window_end = WindowEndBits'(desc.window_start) + WindowSpan;
  assign window_ok = !desc.capture.window || (window_end <= WindowEndBits'(desc.page_beats));

  assign llr_ok = !desc.capture.llr || desc.capture.classify;

  assign bisect_ok = !bisect_order || !(desc.capture.window || desc.capture.hist_dump ||
                                        desc.capture.classify || desc.capture.llr ||
                                        desc.capture.hold);

  assign align_ok = (desc.result_base[2:0] == '0) &&
                    (!desc.capture.classify ||
                     ((desc.ref_base[2:0] == '0) && (desc.ref_stride[2:0] == '0)));

  assign desc_ok = level_ok && order_ok && counts_ok && range_ok && window_ok && llr_ok &&
                   bisect_ok && align_ok;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic [PageBlockBits-1:0] window_bytes;
  logic [PageBlockBits-1:0] record_bytes;

  assign window_bytes = desc.capture.window ? WindowBlockBytes : '0;
  assign record_bytes = desc.capture.read_records ?
      (PageBlockBits'(slots_acc_q) + 1'b1) << RecordShift : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_done    <= 1'b0;
      check_invalid <= 1'b0;
    end else begin
      check_done <= decide_q;
      if (decide_q) begin
        check_invalid <= !desc_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_q) begin
      slots_repeat     <= ReadIndexBits'(slots_acc_q);
      target_repeat    <= target_acc_q;
      page_block_bytes <= window_bytes + record_bytes;
    end
  end

endmodule
