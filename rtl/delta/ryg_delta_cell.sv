// =============================================================================
// ryg_delta_cell.sv
// Cell stage: joins beats with their state and class words
// =============================================================================

module ryg_delta_cell
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Bursts
    input slot_t [SlotCount-1:0] slots,
    input logic  [  TagBits-1:0] next_tag,

    // Beat FIFO head
    input  logic  beat_valid,
    input  beat_t beat,
    output logic  beat_pop,

    // Prefetched state words
    input  logic         state_valid,
    input  state_entry_t state_head,
    output logic         state_pop,

    // Prefetched class words
    input  logic         class_valid,
    input  class_entry_t class_head,
    output logic         class_pop,

    // Write-back of a finished pair
    output logic                     write_valid,
    output logic [PairIndexBits-1:0] write_pair,
    output logic [StateWordBits-1:0] write_word,

    // Stage 2
    output stage_t                            s2_stage,
    output cell_masks_t                       s2_masks,
    output logic          [HalfClassBits-1:0] s2_class,
    output logic                              s2_window_valid,
    output window_write_t                     s2_window,

    // Checker view
    output logic order_error
);

  // ---------------------------------------------------------------------------
  // Burst being consumed
  // ---------------------------------------------------------------------------
  logic      [TagBits-1:0] current_tag_q;
  // verilator lint_off UNUSEDSIGNAL
  // The cell stage reads the flags, level and window fields of the context
  slot_t                   slot;
  read_ctx_t               ctx;
  // verilator lint_on UNUSEDSIGNAL
  logic                    classify;
  logic      [TagBits-1:0] state_age;
  logic      [TagBits-1:0] class_age;
  logic                    state_stale;
  logic                    class_stale;
  logic                    state_ready;
  logic                    class_ready;
  logic                    fire;
  logic                    pair_done;
  logic                    half;

  assign slot        = slots[beat.tag[0]];
  assign ctx         = slot.ctx;
  assign classify    = ctx.classify;

  // Words left by a burst that ended early are older than the current burst
  assign state_age   = current_tag_q - state_head.tag;
  assign class_age   = current_tag_q - class_head.tag;
  assign state_stale = state_valid && (state_age != '0) && (state_age < TagBits'(4));
  assign class_stale = class_valid && (class_age != '0) && (class_age < TagBits'(4));
  assign state_ready = state_valid && (state_head.tag == current_tag_q);
  assign class_ready = !classify || (class_valid && (class_head.tag == current_tag_q));

  assign fire        = beat_valid && (beat.marker || (state_ready && class_ready));
  assign half        = beat.index[0];
  assign pair_done   = fire && !beat.marker && (half || beat.last);

  assign beat_pop    = fire;
  assign state_pop   = pair_done || state_stale;
  assign class_pop   = (pair_done && classify) || class_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_tag_q <= '0;
    end else if (flush) begin
      current_tag_q <= next_tag;
    end else if (fire && beat.last) begin
      current_tag_q <= current_tag_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell logic
  // ---------------------------------------------------------------------------
  cell_ctrl_t                      ctrl;
  logic        [     BeatBits-1:0] conduct;
  logic        [HalfStateBits-1:0] state_old;
  logic        [HalfStateBits-1:0] state_new;
  cell_masks_t                     masks;
  logic        [     BeatBits-1:0] level_write;
  logic        [HalfStateBits-1:0] low_half_q;

  always_comb begin
    ctrl.first_of_page  = ctx.first_of_page;
    ctrl.first_of_level = ctx.first_of_level;
    ctrl.last_of_level  = ctx.last_of_level;
    ctrl.last_of_page   = ctx.last_of_page;
    ctrl.repeat_later   = (ctx.repeat_index != '0);
    ctrl.bisect         = ctx.bisect;
    ctrl.descending     = (ctx.order == OrderDescending) && !ctx.bisect;
  end

  assign conduct = beat.data ^ {BeatBits{ctx.polarity}};
  assign state_old = half ? state_head.word[HalfStateBits+:HalfStateBits] :
      state_head.word[0+:HalfStateBits];

  ryg_delta_cell_logic u_logic (
      .conduct    (conduct),
      .state_old  (state_old),
      .ctrl       (ctrl),
      .state_new  (state_new),
      .masks      (masks),
      .level_write(level_write)
  );

  // ---------------------------------------------------------------------------
  // Write-back, once per pair
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (fire && !beat.marker && !half) begin
      low_half_q <= state_new;
    end
  end

  assign write_valid = pair_done && !flush;
  assign write_pair = beat.index[BeatIndexBits-1:1];
  assign write_word  = half ? {state_new, low_half_q} :
      {state_head.word[HalfStateBits+:HalfStateBits], state_new};

  // ---------------------------------------------------------------------------
  // Window placement
  // ---------------------------------------------------------------------------
  logic [BeatIndexBits-1:0] window_offset;
  logic                     in_window;

  assign window_offset = beat.index - ctx.window_start;
  assign in_window = ctx.window && !ctx.bisect && (beat.index >= ctx.window_start) &&
      (window_offset < BeatIndexBits'(WindowBeats));

  // ---------------------------------------------------------------------------
  // Stage 2 registers
  // ---------------------------------------------------------------------------
  stage_t                            s2_stage_q;
  cell_masks_t                       s2_masks_q;
  logic          [HalfClassBits-1:0] s2_class_q;
  window_write_t                     s2_window_q;
  logic                              s2_window_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_stage_q        <= '0;
      s2_window_valid_q <= 1'b0;
    end else begin
      s2_stage_q.valid  <= fire && !flush;
      s2_window_valid_q <= fire && !flush && !beat.marker && in_window;
      if (fire) begin
        s2_stage_q.tag   <= beat.tag;
        s2_stage_q.last  <= beat.last;
        s2_stage_q.error <= beat.error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      s2_masks_q <= beat.marker ? '0 : masks;
      if (classify) begin
        s2_class_q <= half ? class_head.word[HalfClassBits+:HalfClassBits] :
            class_head.word[0+:HalfClassBits];
      end else begin
        s2_class_q <= '0;
      end
      s2_window_q.buffer      <= slot.window_buffer;
      s2_window_q.addr        <= window_offset[WindowAddrBits-1:0];
      s2_window_q.whole       <= ctx.first_of_page;
      s2_window_q.level       <= ctx.level;
      s2_window_q.conduct     <= masks.conduct;
      s2_window_q.level_write <= level_write;
      s2_window_q.flip_write  <= masks.flip | masks.toggle;
    end
  end

  assign s2_stage = s2_stage_q;
  assign s2_masks = s2_masks_q;
  assign s2_class = s2_class_q;
  assign s2_window = s2_window_q;
  assign s2_window_valid = s2_window_valid_q;

  // Checker view: a data beat must meet the word of its own pair
  assign order_error = fire && ((beat.tag != current_tag_q) || (!beat.marker &&
      ((state_head.pair != beat.index[BeatIndexBits-1:1]) ||
       (classify && (class_head.pair != beat.index[BeatIndexBits-1:1])))));

endmodule
