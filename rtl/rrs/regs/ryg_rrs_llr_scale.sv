// =============================================================================
// ryg_rrs_llr_scale.sv
// Two-stage scaler of one LLR table to channel LLRs
// =============================================================================

module ryg_rrs_llr_scale
  import ryg_pkg::LlrBits;
  import ryg_rrs_pkg::RegionCount;
  import ryg_rrs_pkg::SoftDeltas;
  import ryg_rrs_pkg::SoftCentre;
  import ryg_rrs_pkg::ChanLlrBits;
  import ryg_rrs_pkg::ChanLlrMax;
  import ryg_rrs_pkg::LlrScaleBits;
  import ryg_rrs_pkg::LlrTableBits;
  import ryg_rrs_pkg::rrs_llr_scaled_t;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start,
    input  logic            [LlrTableBits-1:0]              start_table,
    input  logic            [ RegionCount-1:0][LlrBits-1:0] llr_table,
    input  logic            [LlrScaleBits-1:0]              llr_scale,
    output logic                                            done,
    output logic            [LlrTableBits-1:0]              done_table,
    output rrs_llr_scaled_t                                 llr_scaled
);

  localparam logic [LlrBits-1:0] LlrMin = {1'b1, {(LlrBits - 1) {1'b0}}};
  localparam logic [LlrBits-1:0] LlrMax = {1'b0, {(LlrBits - 1) {1'b1}}};
  localparam logic [LlrBits-1:0] ChanMax = LlrBits'(ChanLlrMax);

  function automatic logic [LlrBits-1:0] negate_saturated(input logic [LlrBits-1:0] value);
    return (value == LlrMin) ? LlrMax : (~value + 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Value that the centre bit is right, per difference count
  // ---------------------------------------------------------------------------
  logic [SoftDeltas-1:0][LlrBits-1:0] centre_right;
  logic [   LlrBits-1:0]              above_negated;

  assign above_negated = negate_saturated(llr_table[RegionCount-1]);

  always_comb begin
    for (int unsigned d = 1; d <= SoftCentre; d++) begin
      centre_right[SoftCentre+d] = llr_table[d];
      centre_right[SoftCentre-d] = negate_saturated(llr_table[RegionCount-1-d]);
    end
    centre_right[SoftCentre] = ($signed(llr_table[0]) < $signed(above_negated)) ? llr_table[0] :
        above_negated;
  end

  // Stage register
  logic [  SoftDeltas-1:0][LlrBits-1:0] centre_right_q;
  logic [LlrScaleBits-1:0]              scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done           <= 1'b0;
      done_table     <= '0;
      centre_right_q <= '0;
      scale_q        <= '0;
    end else begin
      done <= start;
      if (start) begin
        done_table     <= start_table;
        centre_right_q <= centre_right;
        scale_q        <= llr_scale;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shift, round half away from zero, clamp
  // ---------------------------------------------------------------------------
  // The magnitude is taken first, so rounding is symmetric. A magnitude of
  // 32,768 plus half of 2^15 still fits in 16 unsigned bits.
  logic [LlrBits-1:0] round_half;

  assign round_half = (LlrBits'(1) << scale_q) >> 1;

  always_comb begin
    for (int unsigned d = 0; d < SoftDeltas; d++) begin
      logic                   negative;
      logic [    LlrBits-1:0] magnitude;
      logic [    LlrBits-1:0] shifted;
      logic [ChanLlrBits-1:0] clamped;

      negative = centre_right_q[d][LlrBits-1];
      magnitude = negative ? (~centre_right_q[d] + 1'b1) : centre_right_q[d];
      shifted = (magnitude + round_half) >> scale_q;
      clamped = (shifted > ChanMax) ? ChanLlrBits'(ChanLlrMax) : shifted[ChanLlrBits-1:0];
      llr_scaled[d] = negative ? (~clamped + 1'b1) : clamped;
    end
  end

endmodule
