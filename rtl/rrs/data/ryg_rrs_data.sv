// =============================================================================
// ryg_rrs_data.sv
// Read data path from PHY beats to channel LLRs
// =============================================================================

module ryg_rrs_data
  import ryg_pkg::BeatBits;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    // verilator lint_off UNUSEDSIGNAL
    // Only the status masks and the hard LLR magnitude are read here
    input rrs_cfg_t                            regs_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input rrs_llr_scaled_t [LlrTableCount-1:0] regs_llr_scaled,

    // PHY read data
    input  logic                phy_data_valid,
    output logic                phy_data_ready,
    input  logic [BeatBits-1:0] phy_data,
    input  logic                phy_data_last,

    // DOUT queue of the command walker
    input  logic      cmd_data_dout_valid,
    output logic      data_cmd_dout_pop,
    input  rrs_dout_t cmd_data_dout,
    input  logic      cmd_data_flush,

    // Reports to the scheduler
    output logic                           data_sched_poll_valid,
    output rrs_poll_result_t               data_sched_poll,
    output logic                           data_sched_burst_end_valid,
    output rrs_burst_end_t                 data_sched_burst_end,
    output logic                           data_sched_first_beat_valid,
    output logic             [CtxBits-1:0] data_sched_first_beat_ctx,

    // Soft buffers
    output logic                               data_soft_start_valid,
    output rrs_soft_start_t                    data_soft_start,
    output logic                               data_soft_beat_valid,
    output logic            [    BeatBits-1:0] data_soft_beat,
    input  logic                               soft_data_state_valid,
    input  logic            [SoftBeatBits-1:0] soft_data_state,

    // Channel LLRs
    output logic                   llr_valid,
    output logic [LlrBeatBits-1:0] llr_data,
    output logic                   llr_last,
    output logic                   llr_aborted,
    output logic [    TagBits-1:0] llr_tag,
    output logic                   llr_link_up,

    // Events
    output rrs_events_t data_regs_events
);

  typedef logic [ChanLlrBits-1:0] chan_llr_t;
  typedef soft_state_t [BeatBits-1:0] beat_state_t;

  // One LLR beat on its way to the stream, hard or soft
  typedef struct packed {
    logic                   soft_beat;
    logic                   last;
    logic                   aborted;
    logic [TagBits-1:0]     tag;
    logic [ChanLlrBits-2:0] hard_llr;
    rrs_llr_scaled_t        table_values;
  } llr_ctrl_t;

  function automatic logic is_delivery(rrs_dout_kind_e kind);
    return (kind == DoutHard) || (kind == DoutSoftLast);
  endfunction

  function automatic logic is_soft(rrs_dout_kind_e kind);
    return (kind == DoutSoftFirst) || (kind == DoutSoftMid) || (kind == DoutSoftLast);
  endfunction

  // ---------------------------------------------------------------------------
  // Ready and link
  // ---------------------------------------------------------------------------
  // Both follow the last flop of the reset synchronizer, so they are high in
  // the first cycle after reset. A flop of this unit would lose that cycle.
  assign phy_data_ready = rst_n;
  assign llr_link_up    = rst_n;

  // ---------------------------------------------------------------------------
  // Current burst
  // ---------------------------------------------------------------------------
  logic                              burst_latched_q;
  rrs_dout_kind_e                    burst_kind_q;
  logic            [    TagBits-1:0] burst_tag_q;
  logic            [ChanLlrBits-2:0] burst_hard_llr_q;
  rrs_llr_scaled_t                   burst_table_q;
  logic            [ CwBeatBits-1:0] beat_count_q;
  logic                              error_hold_q;

  logic                              beat_fire;
  logic                              beat_stray;
  logic                              beat_routed;
  logic                              beat_first;
  logic                              beat_expected_last;
  logic                              beat_length_error;
  logic                              burst_done;
  logic                              burst_latch;
  logic                              close_cut;

  assign beat_fire = phy_data_valid && phy_data_ready;
  assign beat_stray = beat_fire && (cmd_data_flush || !cmd_data_dout_valid || error_hold_q);
  assign beat_routed = beat_fire && !beat_stray;
  assign beat_first = (beat_count_q == '0);
  assign beat_expected_last = (beat_count_q + 1'b1) == cmd_data_dout.beats;
  assign beat_length_error = phy_data_last != beat_expected_last;
  assign burst_done = beat_routed && (phy_data_last || beat_expected_last);
  assign burst_latch = cmd_data_dout_valid && !burst_latched_q;

  // A delivery that sent a beat and is still open gets its closing beat
  assign close_cut = cmd_data_flush && burst_latched_q && is_delivery(
      burst_kind_q
  ) && !beat_first && !error_hold_q;

  assign data_cmd_dout_pop = burst_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_latched_q <= 1'b0;
      beat_count_q    <= '0;
      error_hold_q    <= 1'b0;
    end else if (cmd_data_flush) begin
      burst_latched_q <= 1'b0;
      beat_count_q    <= '0;
      error_hold_q    <= 1'b0;
    end else begin
      if (burst_done) begin
        burst_latched_q <= 1'b0;
      end else if (burst_latch) begin
        burst_latched_q <= 1'b1;
      end
      if (burst_done) begin
        beat_count_q <= '0;
      end else if (beat_routed) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
      if (beat_routed && beat_length_error) begin
        error_hold_q <= 1'b1;
      end
    end
  end

  // Values of the cycle the DOUT becomes the head of the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_kind_q     <= DoutPoll;
      burst_tag_q      <= '0;
      burst_hard_llr_q <= '0;
      burst_table_q    <= '0;
    end else if (burst_latch) begin
      burst_kind_q     <= cmd_data_dout.kind;
      burst_tag_q      <= cmd_data_dout.tag;
      burst_hard_llr_q <= regs_cfg.hard_llr;
      burst_table_q    <= regs_llr_scaled[cmd_data_dout.llr_table];
    end
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  logic [7:0] status_byte;

  assign status_byte = phy_data[7:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_sched_poll_valid       <= 1'b0;
      data_sched_poll             <= '0;
      data_sched_burst_end_valid  <= 1'b0;
      data_sched_burst_end        <= '0;
      data_sched_first_beat_valid <= 1'b0;
      data_sched_first_beat_ctx   <= '0;
      data_regs_events            <= '0;
    end else begin
      data_sched_poll_valid <= beat_routed && (cmd_data_dout.kind == DoutPoll) &&
          !beat_length_error;
      data_sched_poll.die <= cmd_data_dout.die;
      data_sched_poll.ready <= (status_byte & regs_cfg.ready_mask) == regs_cfg.ready_mask;
      data_sched_poll.fail <= (status_byte & regs_cfg.fail_mask) != '0;

      data_sched_burst_end_valid <= burst_done &&
          ((cmd_data_dout.kind != DoutPoll) || beat_length_error);
      data_sched_burst_end.die <= cmd_data_dout.die;
      data_sched_burst_end.ctx <= cmd_data_dout.ctx;
      data_sched_burst_end.kind <= cmd_data_dout.kind;
      data_sched_burst_end.length_error <= beat_length_error;

      data_sched_first_beat_valid <= beat_routed && beat_first && is_delivery(cmd_data_dout.kind);
      data_sched_first_beat_ctx <= cmd_data_dout.ctx;

      data_regs_events.delivery <= beat_routed && beat_first && is_delivery(cmd_data_dout.kind);
      data_regs_events.stray_beat <= beat_stray;
    end
  end

  // ---------------------------------------------------------------------------
  // Soft buffer feed
  // ---------------------------------------------------------------------------
  rrs_soft_op_e soft_op;

  always_comb begin
    unique case (cmd_data_dout.kind)
      DoutSoftFirst: soft_op = SoftInit;
      DoutSoftLast:  soft_op = SoftFinal;
      default:       soft_op = SoftUpdate;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_soft_start_valid <= 1'b0;
      data_soft_start       <= '0;
      data_soft_beat_valid  <= 1'b0;
    end else begin
      data_soft_start_valid <= beat_routed && beat_first && is_soft(cmd_data_dout.kind);
      data_soft_beat_valid  <= beat_routed && is_soft(cmd_data_dout.kind);
      if (beat_routed && beat_first) begin
        data_soft_start.op         <= soft_op;
        data_soft_start.buffer     <= cmd_data_dout.buffer;
        data_soft_start.soft_index <= cmd_data_dout.soft_index;
        data_soft_start.beats      <= cmd_data_dout.beats;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_routed) begin
      data_soft_beat <= phy_data;
    end
  end

  // ---------------------------------------------------------------------------
  // LLR pipeline
  // ---------------------------------------------------------------------------
  // Stage 1 holds the beat as it goes to the soft buffer. The delay line
  // behind it matches the soft buffer latency, so hard and soft beats leave
  // in arrival order.
  logic                                      s1_valid_q;
  logic                                      s1_soft_q;
  logic                                      s1_last_q;
  logic                                      s1_aborted_q;
  logic      [    TagBits-1:0]               s1_tag_q;
  logic      [   BeatBits-1:0]               s1_bits_q;
  logic      [SoftLatency-1:0]               delay_valid_q;
  llr_ctrl_t [SoftLatency-1:0]               delay_ctrl_q;
  logic      [SoftLatency-1:0][BeatBits-1:0] delay_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_soft_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_aborted_q <= 1'b0;
      s1_tag_q <= '0;
    end else begin
      s1_valid_q <= (beat_routed && is_delivery(cmd_data_dout.kind)) || close_cut;
      if (close_cut) begin
        s1_soft_q    <= 1'b0;
        s1_last_q    <= 1'b1;
        s1_aborted_q <= 1'b1;
        s1_tag_q     <= burst_tag_q;
      end else if (beat_routed) begin
        s1_soft_q    <= (cmd_data_dout.kind == DoutSoftLast);
        s1_last_q    <= burst_done;
        s1_aborted_q <= beat_length_error;
        s1_tag_q     <= cmd_data_dout.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_routed) begin
      s1_bits_q <= phy_data;
    end
  end

  // The latched values belong to the stage 1 beat: a following burst latches
  // its own no earlier than the cycle this beat leaves stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
      delay_ctrl_q  <= '0;
    end else begin
      delay_valid_q[0] <= s1_valid_q;
      if (s1_valid_q) begin
        delay_ctrl_q[0].soft_beat    <= s1_soft_q;
        delay_ctrl_q[0].last         <= s1_last_q;
        delay_ctrl_q[0].aborted      <= s1_aborted_q;
        delay_ctrl_q[0].tag          <= s1_tag_q;
        delay_ctrl_q[0].hard_llr     <= burst_hard_llr_q;
        delay_ctrl_q[0].table_values <= burst_table_q;
      end
      for (int stage = 1; stage < SoftLatency; stage++) begin
        delay_valid_q[stage] <= delay_valid_q[stage-1];
        if (delay_valid_q[stage-1]) begin
          delay_ctrl_q[stage] <= delay_ctrl_q[stage-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      delay_bits_q[0] <= s1_bits_q;
    end
    for (int stage = 1; stage < SoftLatency; stage++) begin
      if (delay_valid_q[stage-1]) begin
        delay_bits_q[stage] <= delay_bits_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LLR mapping
  // ---------------------------------------------------------------------------
  llr_ctrl_t                            map_ctrl;
  chan_llr_t   [(1<<SoftIndexBits)-1:0] table_padded;
  logic        [          BeatBits-1:0] map_bits;
  beat_state_t                          map_state;
  chan_llr_t                            hard_plus;
  chan_llr_t                            hard_minus;
  chan_llr_t   [          BeatBits-1:0] map_llr;

  assign map_ctrl   = delay_ctrl_q[SoftLatency-1];
  assign map_bits   = delay_bits_q[SoftLatency-1];
  assign map_state  = soft_data_state;
  assign hard_plus  = {1'b0, map_ctrl.hard_llr};
  assign hard_minus = -hard_plus;

  // Padded to a power of two, so the index of a noisy cell stays in range
  always_comb begin
    table_padded                 = '0;
    table_padded[SoftDeltas-1:0] = map_ctrl.table_values;
  end

  // Noisy cells are erasures, and so is every cell of a soft beat whose state
  // did not come back. Table entry d + 3 holds the LLR of the centre
  // bit for difference count d, negated for a centre bit of one.
  always_comb begin
    for (int i = 0; i < BeatBits; i++) begin
      chan_llr_t value;
      value = table_padded[3'(map_state[i].delta+3'd3)];
      if (map_ctrl.aborted) begin
        map_llr[i] = '0;
      end else if (!map_ctrl.soft_beat) begin
        map_llr[i] = map_bits[i] ? hard_minus : hard_plus;
      end else if (!soft_data_state_valid || (map_state[i].delta == SoftNoisy)) begin
        map_llr[i] = '0;
      end else begin
        map_llr[i] = map_state[i].centre ? -value : value;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid   <= 1'b0;
      llr_data    <= '0;
      llr_last    <= 1'b0;
      llr_aborted <= 1'b0;
      llr_tag     <= '0;
    end else begin
      llr_valid <= delay_valid_q[SoftLatency-1];
      if (delay_valid_q[SoftLatency-1]) begin
        llr_data    <= map_llr;
        llr_last    <= map_ctrl.last;
        llr_aborted <= map_ctrl.aborted;
        llr_tag     <= map_ctrl.tag;
      end
    end
  end

endmodule
