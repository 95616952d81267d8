// =============================================================================
// ryg_writer_arbiter.sv
// Burst arbitration and beat routing into the burst buffer
// =============================================================================

module ryg_writer_arbiter
  import ryg_pkg::*;
#(
    parameter int unsigned Sources = 3,
    localparam int unsigned BurstBeatBits = $clog2(AxiBurstMax + 1),
    localparam int unsigned LenBits = $clog2(AxiBurstMax)
) (
    input logic clk,
    input logic rst_n,
    input logic stop,

    // Bursts offered by the sources, lowest index first
    input  logic [Sources-1:0]                    burst_valid,
    output logic [Sources-1:0]                    burst_grant,
    input  logic [Sources-1:0][  AxiAddrBits-1:0] burst_addr,
    input  logic [Sources-1:0][BurstBeatBits-1:0] burst_beats,

    // Beats of the sources
    input  logic [Sources-1:0]               beat_valid,
    output logic [Sources-1:0]               beat_take,
    input  logic [Sources-1:0][BeatBits-1:0] beat_data,

    // Burst buffer
    output logic                   buffer_beat_valid,
    input  logic                   buffer_beat_ready,
    output logic [   BeatBits-1:0] buffer_beat_data,
    output logic                   buffer_beat_last,
    output logic                   buffer_burst_valid,
    input  logic                   buffer_burst_ready,
    output logic [AxiAddrBits-1:0] buffer_burst_addr,
    output logic [    LenBits-1:0] buffer_burst_len,

    output logic idle
);

  logic                     busy_q;
  logic [      Sources-1:0] source_q;
  logic [BurstBeatBits-1:0] left_q;
  logic [  AxiAddrBits-1:0] addr_q;
  logic [BurstBeatBits-1:0] beats_q;
  logic                     last_beat;
  logic                     source_beat_valid;
  logic                     take;
  logic                     free;
  logic [      Sources-1:0] pick;
  logic                     grant;
  logic [  AxiAddrBits-1:0] pick_addr;
  logic [BurstBeatBits-1:0] pick_beats;

  // ---------------------------------------------------------------------------
  // Beats of the current burst
  // ---------------------------------------------------------------------------
  // The last beat waits for room in the command queue, so a burst's command
  // is queued in the cycle its last beat enters the buffer.
  always_comb begin
    source_beat_valid = 1'b0;
    buffer_beat_data  = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      source_beat_valid = source_beat_valid || (source_q[source] && beat_valid[source]);
      buffer_beat_data  = buffer_beat_data | ({BeatBits{source_q[source]}} & beat_data[source]);
    end
  end

  assign last_beat = (left_q == BurstBeatBits'(1'b1));
  assign buffer_beat_valid = busy_q && !stop && source_beat_valid
                           && (!last_beat || buffer_burst_ready);
  assign buffer_beat_last = last_beat;
  assign take = buffer_beat_valid && buffer_beat_ready;
  assign beat_take = take ? source_q : '0;

  assign buffer_burst_valid = take && last_beat;
  assign buffer_burst_addr = addr_q;
  assign buffer_burst_len = LenBits'(beats_q - BurstBeatBits'(1'b1));

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  assign free = !busy_q || (take && last_beat);

  always_comb begin
    pick = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (burst_valid[source] && (pick == '0)) begin
        pick[source] = 1'b1;
      end
    end
  end

  always_comb begin
    pick_addr  = '0;
    pick_beats = '0;
    for (int unsigned source = 0; source < Sources; source++) begin
      pick_addr  = pick_addr | ({AxiAddrBits{pick[source]}} & burst_addr[source]);
      pick_beats = pick_beats | ({BurstBeatBits{pick[source]}} & burst_beats[source]);
    end
  end

  assign grant = free && (pick != '0) && !stop;
  assign burst_grant = grant ? pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      source_q <= '0;
      left_q   <= '0;
      addr_q   <= '0;
      beats_q  <= '0;
    end else if (stop) begin
      busy_q <= 1'b0;
    end else if (grant) begin
      busy_q   <= 1'b1;
      source_q <= pick;
      left_q   <= pick_beats;
      addr_q   <= pick_addr;
      beats_q  <= pick_beats;
    end else if (take) begin
      left_q <= left_q - 1'b1;
      if (last_beat) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign idle = !busy_q;

endmodule
