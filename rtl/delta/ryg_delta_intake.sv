// =============================================================================
// ryg_delta_intake.sv
// PHY beat intake, burst tracking and beat FIFO
// =============================================================================

module ryg_delta_intake
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PHY read data
    input  logic                phy_data_valid,
    output logic                phy_data_ready,
    input  logic [BeatBits-1:0] phy_data,
    input  logic                phy_data_last,

    // Burst start and stop
    input logic                     burst_start,
    input logic [      TagBits-1:0] start_tag,
    input logic [BeatIndexBits-1:0] start_beats,
    input logic                     flush,

    // Early end of a burst
    output logic                     trunc_valid,
    output logic [      TagBits-1:0] trunc_tag,
    output logic [BeatIndexBits-1:0] trunc_beats,

    // Beat FIFO head
    output logic                      beat_valid,
    output beat_t                     beat_head,
    input  logic                      beat_pop,
    output logic  [BeatCountBits-1:0] beat_count,

    // Status
    output logic burst_active,
    output logic beat_taken,
    output logic stray_beat,
    output logic stall,
    output logic beat_overflow
);

  // ---------------------------------------------------------------------------
  // Burst state
  // ---------------------------------------------------------------------------
  logic                      ready;
  logic                      active_q;
  logic  [      TagBits-1:0] tag_q;
  logic  [BeatIndexBits-1:0] taken_q;
  logic  [BeatIndexBits-1:0] beats_q;
  logic                      beat_taken_q;
  logic                      stray_q;
  logic                      stall_q;

  logic                      beat_fire;
  logic                      take;
  logic                      expected_last;
  logic                      beat_end;
  logic                      beat_error;
  logic                      cut;
  logic                      push_valid;
  logic                      push_ready;
  beat_t                     push_beat;

  // Ready follows the synchronized reset itself, so beats are taken from the first cycle out of
  // reset and never refused after it
  assign ready         = rst_n;
  assign beat_fire     = phy_data_valid && ready;
  assign take          = beat_fire && active_q;
  assign expected_last = (taken_q == beats_q - 1'b1);
  assign beat_end      = take && (phy_data_last || expected_last);
  assign beat_error    = take && (phy_data_last != expected_last);

  // A DOUT that transfers while beats are still expected ends the old burst
  assign cut           = burst_start && active_q && !beat_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      tag_q        <= '0;
      taken_q      <= '0;
      beats_q      <= '0;
      beat_taken_q <= 1'b0;
      stray_q      <= 1'b0;
      stall_q      <= 1'b0;
    end else begin
      beat_taken_q <= take;
      stray_q      <= beat_fire && !active_q;
      stall_q      <= phy_data_valid && !ready;

      if (flush) begin
        active_q <= 1'b0;
      end else if (burst_start) begin
        active_q <= 1'b1;
        tag_q    <= start_tag;
        taken_q  <= '0;
        beats_q  <= start_beats;
      end else if (take) begin
        taken_q <= taken_q + 1'b1;
        if (beat_end) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat FIFO
  // ---------------------------------------------------------------------------
  always_comb begin
    push_beat        = '0;
    push_beat.tag    = tag_q;
    push_beat.index  = taken_q;
    push_beat.marker = !take;
    push_beat.last   = beat_end || cut;
    push_beat.error  = beat_error || cut;
    push_beat.data   = take ? phy_data : '0;
  end

  assign push_valid = (take || cut) && !flush;

  ryg_fifo #(
      .Width($bits(beat_t)),
      .Depth(BeatFifoDepth)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_beat),
      .pop_valid (beat_valid),
      .pop_ready (beat_pop),
      .pop_data  (beat_head),
      .count     (beat_count)
  );

  // ---------------------------------------------------------------------------
  // Truncation of the burst length
  // ---------------------------------------------------------------------------
  assign trunc_valid    = (beat_error || cut) && !flush;
  assign trunc_tag      = tag_q;
  assign trunc_beats    = taken_q + BeatIndexBits'(take);

  assign phy_data_ready = ready;
  assign burst_active   = active_q;
  assign beat_taken     = beat_taken_q;
  assign stray_beat     = stray_q;
  assign stall          = stall_q;
  assign beat_overflow  = push_valid && !push_ready;

endmodule
