// =============================================================================
// ryg_writer_cursor.sv
// Cuts one write segment into AXI bursts
// =============================================================================

module ryg_writer_cursor
  import ryg_pkg::*;
#(
    localparam int unsigned BurstBeatBits = $clog2(AxiBurstMax + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Segment
    input logic                     load,
    input logic [  AxiAddrBits-1:0] load_addr,
    input logic [BeatIndexBits-1:0] load_beats,

    // Next burst of the segment
    output logic                     burst_valid,
    input  logic                     burst_grant,
    output logic [  AxiAddrBits-1:0] burst_addr,
    output logic [BurstBeatBits-1:0] burst_beats,

    output logic idle
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatBytesLog = 3;
  localparam int unsigned BoundaryBytesLog = 12;
  localparam int unsigned BoundaryBeats = 1 << (BoundaryBytesLog - BeatBytesLog);
  localparam int unsigned RoomBits = $clog2(BoundaryBeats + 1);

  logic [               AxiAddrBits-1:0] addr_q;
  logic [AxiAddrBits-1:BoundaryBytesLog] addr_block_next_q;
  logic [            BoundaryBytesLog:0] addr_low_sum;
  logic [               AxiAddrBits-1:0] addr_next;
  logic [             BeatIndexBits-1:0] remaining_q;
  logic [             BurstBeatBits-1:0] beats_q;
  logic                                  valid_q;
  logic [                  RoomBits-1:0] boundary_room;
  logic [             BurstBeatBits-1:0] capped_beats;
  logic [             BurstBeatBits-1:0] beats_d;

  // ---------------------------------------------------------------------------
  // Burst length
  // ---------------------------------------------------------------------------
  assign boundary_room = RoomBits'(BoundaryBeats)
                       - RoomBits'(addr_q[BoundaryBytesLog-1:BeatBytesLog]);

  always_comb begin
    if (remaining_q > BeatIndexBits'(AxiBurstMax)) begin
      capped_beats = BurstBeatBits'(AxiBurstMax);
    end else begin
      capped_beats = BurstBeatBits'(remaining_q);
    end

    if (RoomBits'(capped_beats) > boundary_room) begin
      beats_d = BurstBeatBits'(boundary_room);
    end else begin
      beats_d = capped_beats;
    end
  end

  // ---------------------------------------------------------------------------
  // Next burst address
  // ---------------------------------------------------------------------------
  // A burst adds at most one carry above the 4 KB block, so the incremented block
  // address is registered with the burst length and the grant only adds the low bits.
  assign addr_low_sum = {1'b0, addr_q[BoundaryBytesLog-1:0]}
                      + (BoundaryBytesLog + 1)'({beats_q, BeatBytesLog'(0)});
  assign addr_next = {
    addr_low_sum[BoundaryBytesLog] ? addr_block_next_q : addr_q[AxiAddrBits-1:BoundaryBytesLog],
    addr_low_sum[BoundaryBytesLog-1:0]
  };

  // ---------------------------------------------------------------------------
  // Cursor
  // ---------------------------------------------------------------------------
  // The length of the next burst is registered one cycle after each grant, so
  // a source granted a one-beat burst misses the next arbitration round.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q            <= '0;
      addr_block_next_q <= '0;
      remaining_q       <= '0;
      beats_q           <= '0;
      valid_q           <= 1'b0;
    end else if (clear) begin
      remaining_q <= '0;
      valid_q     <= 1'b0;
    end else if (load) begin
      addr_q      <= load_addr;
      remaining_q <= load_beats;
      valid_q     <= 1'b0;
    end else if (burst_grant) begin
      addr_q      <= addr_next;
      remaining_q <= remaining_q - BeatIndexBits'(beats_q);
      valid_q     <= 1'b0;
    end else if (!valid_q && (remaining_q != '0)) begin
      addr_block_next_q <= addr_q[AxiAddrBits-1:BoundaryBytesLog] + 1'b1;
      beats_q           <= beats_d;
      valid_q           <= 1'b1;
    end
  end

  assign burst_valid = valid_q;
  assign burst_addr  = addr_q;
  assign burst_beats = beats_q;
  assign idle        = (remaining_q == '0);

endmodule
