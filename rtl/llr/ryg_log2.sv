// =============================================================================
// ryg_log2.sv
// Pipelined log2 of a nonzero count by table lookup
// =============================================================================

module ryg_log2
  import ryg_pkg::*;
#(
    parameter int unsigned TagBits = 4
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [SumBits-1:0] in_value,
    input logic [TagBits-1:0] in_tag,

    output logic                out_valid,
    output logic [Log2Bits-1:0] out_log2,
    output logic [ TagBits-1:0] out_tag
);

  localparam int unsigned PosBits = $clog2(SumBits);
  localparam int unsigned FracBits = 16;
  localparam int unsigned SegmentBits = 4;
  localparam int unsigned InterpBits = 12;
  localparam int unsigned SubBits = 4;
  localparam int unsigned BaseBits = 16;
  localparam int unsigned DeltaBits = 13;
  localparam int unsigned CorrBits = 6;
  localparam int unsigned ProductBits = DeltaBits + InterpBits;

  // ===========================================================================
  // Stage 1: leading one
  // ===========================================================================
  logic [PosBits-1:0] lead_pos_d;
  logic [PosBits-1:0] lead_pos_s1;
  logic [SumBits-1:0] value_s1;
  logic [TagBits-1:0] tag_s1;
  logic               valid_s1;

  always_comb begin
    lead_pos_d = '0;
    for (int bit_index = 0; bit_index < SumBits; bit_index++) begin
      if (in_value[bit_index]) begin
        lead_pos_d = PosBits'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      lead_pos_s1 <= lead_pos_d;
      value_s1    <= in_value;
      tag_s1      <= in_tag;
    end
  end

  // ===========================================================================
  // Stage 2: normalize the mantissa
  // ===========================================================================
  // Only the leading fraction bits feed the tables
  // verilator lint_off UNUSEDSIGNAL
  logic [ SumBits-1:0] mantissa_d;
  // verilator lint_on UNUSEDSIGNAL
  logic [FracBits-1:0] frac_s2;
  logic [ PosBits-1:0] lead_pos_s2;
  logic [ TagBits-1:0] tag_s2;
  logic                valid_s2;

  assign mantissa_d = value_s1 << (PosBits'(SumBits - 1) - lead_pos_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      frac_s2     <= mantissa_d[SumBits-2-:FracBits];
      lead_pos_s2 <= lead_pos_s1;
      tag_s2      <= tag_s1;
    end
  end

  // ===========================================================================
  // Stage 3: segment and correction tables
  // ===========================================================================
  logic [SegmentBits-1:0] segment;
  logic [   BaseBits-1:0] base_d;
  logic [  DeltaBits-1:0] delta_d;
  logic [   CorrBits-1:0] corr_d;
  logic [   BaseBits-1:0] base_s3;
  logic [  DeltaBits-1:0] delta_s3;
  logic [   CorrBits-1:0] corr_s3;
  logic [ InterpBits-1:0] interp_s3;
  logic [    PosBits-1:0] lead_pos_s3;
  logic [    TagBits-1:0] tag_s3;
  logic                   valid_s3;

  assign segment = frac_s2[FracBits-1-:SegmentBits];

  ryg_log2_rom u_rom (
      .segment(segment),
      .base   (base_d),
      .delta  (delta_d)
  );

  ryg_log2_corr_rom u_corr_rom (
      .index     ({segment, frac_s2[InterpBits-1-:SubBits]}),
      .correction(corr_d)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      base_s3     <= base_d;
      delta_s3    <= delta_d;
      corr_s3     <= corr_d;
      interp_s3   <= frac_s2[InterpBits-1:0];
      lead_pos_s3 <= lead_pos_s2;
      tag_s3      <= tag_s2;
    end
  end

  // ===========================================================================
  // Stage 4: interpolation multiply
  // ===========================================================================
  logic [ProductBits-1:0] product_s4;
  logic [   BaseBits-1:0] base_s4;
  logic [   CorrBits-1:0] corr_s4;
  logic [    PosBits-1:0] lead_pos_s4;
  logic [    TagBits-1:0] tag_s4;
  logic                   valid_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      product_s4  <= ProductBits'(delta_s3) * ProductBits'(interp_s3);
      base_s4     <= base_s3;
      corr_s4     <= corr_s3;
      lead_pos_s4 <= lead_pos_s3;
      tag_s4      <= tag_s3;
    end
  end

  // ===========================================================================
  // Stage 5: sum of table, slope and correction
  // ===========================================================================
  localparam logic [ProductBits-1:0] RoundHalf = ProductBits'(1) << (InterpBits - 1);

  logic [ProductBits-1:0] product_rounded;
  logic [     FracBits:0] frac_sum;

  assign product_rounded = product_s4 + RoundHalf;
  assign frac_sum = (FracBits + 1)'(base_s4)
                  + (FracBits + 1)'(product_rounded >> InterpBits)
                  + (FracBits + 1)'(corr_s4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      out_log2 <= {lead_pos_s4, FracBits'(0)} + Log2Bits'(frac_sum);
      out_tag  <= tag_s4;
    end
  end

endmodule
