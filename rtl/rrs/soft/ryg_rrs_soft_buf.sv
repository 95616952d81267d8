// =============================================================================
// ryg_rrs_soft_buf.sv
// Soft-read state buffers with per-beat combine
// =============================================================================

module ryg_rrs_soft_buf
  import ryg_pkg::BeatBits;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operations and beats from the data path
    input logic                           data_soft_start_valid,
    input rrs_soft_start_t                data_soft_start,
    input logic                           data_soft_beat_valid,
    input logic            [BeatBits-1:0] data_soft_beat,
    input logic                           cmd_data_flush,

    // Combined states of SoftFinal beats
    output logic                    soft_data_state_valid,
    output logic [SoftBeatBits-1:0] soft_data_state
);

  typedef soft_state_t [BeatBits-1:0] beat_state_t;

  // One beat on its way through the pipeline. own marks a beat of the
  // operation still in progress, which a flush may cut.
  typedef struct packed {
    rrs_soft_op_e            op;
    logic                    buffer;
    logic                    below;
    logic [SoftAddrBits-1:0] word;
    logic                    half;
    logic                    read;
    logic                    write;
    logic                    own;
  } beat_ctrl_t;

  typedef struct packed {
    logic                    buffer;
    logic [SoftAddrBits-1:0] word;
    logic                    half_only;
    logic [SoftWordBits-1:0] data;
  } write_slot_t;

  // ---------------------------------------------------------------------------
  // Operation in progress
  // ---------------------------------------------------------------------------
  logic                             op_active_q;
  rrs_soft_op_e                     op_kind_q;
  logic                             op_buffer_q;
  logic         [SoftIndexBits-1:0] op_index_q;
  logic         [   CwBeatBits-1:0] op_beats_q;
  logic         [   CwBeatBits-1:0] op_count_q;

  logic                             start;
  rrs_soft_op_e                     cur_kind;
  logic                             cur_buffer;
  logic         [SoftIndexBits-1:0] cur_index;
  logic         [   CwBeatBits-1:0] cur_beats;
  logic         [   CwBeatBits-1:0] beat_index;
  logic                             beat_take;
  logic                             beat_last;
  logic                             cut;
  beat_ctrl_t                       in_ctrl;

  assign start      = data_soft_start_valid;
  assign cur_kind   = start ? data_soft_start.op : op_kind_q;
  assign cur_buffer = start ? data_soft_start.buffer : op_buffer_q;
  assign cur_index  = start ? data_soft_start.soft_index : op_index_q;
  assign cur_beats  = start ? data_soft_start.beats : op_beats_q;
  assign beat_index = start ? '0 : op_count_q;

  assign beat_take  = data_soft_beat_valid && (start || op_active_q);
  assign beat_last  = (beat_index + 1'b1) == cur_beats;

  // A flush cuts the operation unless the beat of this cycle completes it
  assign cut        = cmd_data_flush && (start || op_active_q) && !(beat_take && beat_last);

  always_comb begin
    in_ctrl        = '0;
    in_ctrl.op     = cur_kind;
    in_ctrl.buffer = cur_buffer;
    in_ctrl.below  = (cur_index < SoftIndexBits'(SoftCentre));
    in_ctrl.word   = SoftAddrBits'(beat_index[CwBeatBits-1:1]);
    in_ctrl.half   = beat_index[0];
    in_ctrl.read   = (cur_kind != SoftInit) && !beat_index[0];
    in_ctrl.write  = (cur_kind != SoftFinal) && (beat_index[0] || beat_last) && !cut;
    in_ctrl.own    = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_active_q <= 1'b0;
      op_kind_q   <= SoftInit;
      op_buffer_q <= 1'b0;
      op_index_q  <= '0;
      op_beats_q  <= '0;
      op_count_q  <= '0;
    end else begin
      if (start) begin
        op_kind_q   <= data_soft_start.op;
        op_buffer_q <= data_soft_start.buffer;
        op_index_q  <= data_soft_start.soft_index;
        op_beats_q  <= data_soft_start.beats;
      end
      if (beat_take) begin
        op_count_q <= beat_index + 1'b1;
      end else if (start) begin
        op_count_q <= '0;
      end
      if (cmd_data_flush || (beat_take && beat_last)) begin
        op_active_q <= 1'b0;
      end else if (start) begin
        op_active_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat pipeline
  // ---------------------------------------------------------------------------
  logic                      s1_valid_q;
  beat_ctrl_t                s1_ctrl_q;
  logic       [BeatBits-1:0] s1_beat_q;
  logic                      s2_valid_q;
  beat_ctrl_t                s2_ctrl_q;
  logic       [BeatBits-1:0] s2_beat_q;
  logic                      s3_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // The read flag has done its work by the last stage
  beat_ctrl_t                s3_ctrl_q;
  // verilator lint_on UNUSEDSIGNAL
  logic       [BeatBits-1:0] s3_beat_q;

  // A start moves every beat in flight out of the operation in progress, and
  // a flush then drops the writes of the beats that still belong to it
  function automatic beat_ctrl_t advance(beat_ctrl_t ctrl, logic start_now, logic cut_now);
    beat_ctrl_t next;
    next       = ctrl;
    next.own   = ctrl.own && !start_now;
    next.write = ctrl.write && !(cut_now && ctrl.own && !start_now);
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beat_take;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_ctrl_q <= '0;
      s2_ctrl_q <= '0;
      s3_ctrl_q <= '0;
    end else begin
      if (beat_take) begin
        s1_ctrl_q <= in_ctrl;
      end
      if (s1_valid_q) begin
        s2_ctrl_q <= advance(s1_ctrl_q, start, cut);
      end
      if (s2_valid_q) begin
        s3_ctrl_q <= advance(s2_ctrl_q, start, cut);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      s1_beat_q <= data_soft_beat;
    end
    if (s1_valid_q) begin
      s2_beat_q <= s1_beat_q;
    end
    if (s2_valid_q) begin
      s3_beat_q <= s2_beat_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer RAMs
  // ---------------------------------------------------------------------------
  write_slot_t                                      slot_q;
  logic                                             slot_valid_q;
  logic                                             slot_own_q;
  logic                                             slot_drop;
  logic        [ BufferCount-1:0]                   ram_read;
  logic        [ BufferCount-1:0]                   ram_write;
  logic        [ BufferCount-1:0][SoftAddrBits-1:0] ram_addr;
  logic        [ BufferCount-1:0][SoftWordBits-1:0] ram_read_data;
  logic        [SoftWordBits-1:0]                   slot_mask;
  logic        [ BufferCount-1:0][SoftWordBits-1:0] word_q;

  assign slot_drop = cut && slot_own_q && !start;
  assign slot_mask = slot_q.half_only ? {{SoftBeatBits{1'b0}}, {SoftBeatBits{1'b1}}} :
      {SoftWordBits{1'b1}};

  // Reads of the beat pipeline take the port, and the write slot waits for a
  // free cycle. Reads come at most every other cycle on one buffer, so the
  // slot always drains before the next word is ready.
  for (genvar b = 0; b < BufferCount; b++) begin : g_buffer
    assign ram_read[b]  = s1_valid_q && s1_ctrl_q.read && (s1_ctrl_q.buffer == b);
    assign ram_write[b] = slot_valid_q && (slot_q.buffer == b) && !ram_read[b] && !slot_drop;
    assign ram_addr[b]  = ram_read[b] ? s1_ctrl_q.word : slot_q.word;

    ryg_ram_1p #(
        .Depth(SoftRamDepth),
        .Width(SoftWordBits)
    ) u_ram (
        .clk       (clk),
        .enable    (ram_read[b] || ram_write[b]),
        .write     (ram_write[b]),
        .addr      (ram_addr[b]),
        .write_data(slot_q.data),
        .write_mask(slot_mask),
        .read_data (ram_read_data[b])
    );
  end

  // Macro outputs registered before any logic
  always_ff @(posedge clk) begin
    for (int b = 0; b < BufferCount; b++) begin
      if (s2_valid_q && s2_ctrl_q.read && (s2_ctrl_q.buffer == 1'(b))) begin
        word_q[b] <= ram_read_data[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Combine
  // ---------------------------------------------------------------------------
  beat_state_t old_state;
  beat_state_t new_state;

  assign old_state = s3_ctrl_q.half ? word_q[s3_ctrl_q.buffer][SoftBeatBits+:SoftBeatBits] :
      word_q[s3_ctrl_q.buffer][0+:SoftBeatBits];

  always_comb begin
    for (int i = 0; i < BeatBits; i++) begin
      new_state[i] = old_state[i];
      if (s3_ctrl_q.op == SoftInit) begin
        new_state[i] = '{centre: s3_beat_q[i], delta: 3'd0};
      end else if ((old_state[i].delta != SoftNoisy) && (s3_beat_q[i] != old_state[i].centre)) begin
        // Counts stop at +3 and -3 so that a repeated read cannot reach the noisy code
        if (s3_ctrl_q.below) begin
          if (old_state[i].delta[2]) begin
            new_state[i].delta = SoftNoisy;
          end else if (old_state[i].delta != 3'd3) begin
            new_state[i].delta = old_state[i].delta + 3'd1;
          end
        end else begin
          if (!old_state[i].delta[2] && (old_state[i].delta != 3'd0)) begin
            new_state[i].delta = SoftNoisy;
          end else if (old_state[i].delta != 3'd5) begin
            new_state[i].delta = old_state[i].delta - 3'd1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly and write slot
  // ---------------------------------------------------------------------------
  logic                    slot_push;
  logic [SoftBeatBits-1:0] low_half_q;

  assign slot_push = s3_valid_q && s3_ctrl_q.write && !(cut && s3_ctrl_q.own && !start);

  always_ff @(posedge clk) begin
    if (s3_valid_q && (s3_ctrl_q.op != SoftFinal) && !s3_ctrl_q.half) begin
      low_half_q <= new_state;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_own_q   <= 1'b0;
    end else begin
      if (slot_push) begin
        slot_valid_q <= 1'b1;
        slot_own_q   <= s3_ctrl_q.own && !start;
      end else begin
        if (slot_drop || (slot_valid_q && !ram_read[slot_q.buffer])) begin
          slot_valid_q <= 1'b0;
        end
        if (start) begin
          slot_own_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_push) begin
      slot_q.buffer <= s3_ctrl_q.buffer;
      slot_q.word <= s3_ctrl_q.word;
      slot_q.half_only <= !s3_ctrl_q.half;
      slot_q.data <= s3_ctrl_q.half ? {new_state, low_half_q} : {{SoftBeatBits{1'b0}}, new_state};
    end
  end

  // ---------------------------------------------------------------------------
  // State output
  // ---------------------------------------------------------------------------
  logic                    out_valid_q;
  logic [SoftBeatBits-1:0] out_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s3_valid_q && (s3_ctrl_q.op == SoftFinal);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q && (s3_ctrl_q.op == SoftFinal)) begin
      out_state_q <= new_state;
    end
  end

  assign soft_data_state_valid = out_valid_q;
  assign soft_data_state       = out_state_q;

endmodule
