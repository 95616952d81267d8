// =============================================================================
// ryg_offset_encode.sv
// Read-offset byte encoder of a level table entry
// =============================================================================

module ryg_offset_encode
  import ryg_pkg::*;
(
    input  logic signed [LevelBits-1:0] offset,
    input  encoding_e                   encoding,
    input  logic        [          3:0] field_width,
    input  logic        [          2:0] bit_pos,
    input  logic        [          7:0] const_bits,
    output logic        [          7:0] offset_byte
);

  localparam int unsigned ByteBits = 8;
  localparam int unsigned WideBits = ByteBits + 1;

  logic [WideBits-1:0] width_power;
  logic [WideBits-1:0] width_ones;
  logic [ByteBits-1:0] sign_weight;
  logic [ByteBits-1:0] field_mask;
  logic [ByteBits-1:0] magnitude;
  logic [ByteBits-1:0] field_twos;
  logic [ByteBits-1:0] field_sign_mag;
  logic [ByteBits-1:0] field_offset_bin;
  logic [ByteBits-1:0] field;

  // Field mask
  // A width above 8 shifts the power out, so the ones wrap to all set and the
  // mask is clipped at bit 7.
  assign width_power = WideBits'(1'b1) << field_width;
  assign width_ones = width_power - WideBits'(1'b1);
  assign sign_weight = width_power[ByteBits:1];
  assign field_mask = width_ones[ByteBits-1:0] << bit_pos;

  // Field per encoding
  assign field_twos = $unsigned(offset);
  assign magnitude = offset[LevelBits-1] ? -field_twos : field_twos;
  assign field_sign_mag = (magnitude & (width_ones[ByteBits:1])) |
      (offset[LevelBits-1] ? sign_weight : '0);
  assign field_offset_bin = field_twos + sign_weight;

  always_comb begin
    unique case (encoding)
      EncSignMag:   field = field_sign_mag;
      EncOffsetBin: field = field_offset_bin;
      EncTwos:      field = field_twos;
      EncReserved:  field = field_twos;
    endcase
  end

  // Byte merge
  assign offset_byte = (const_bits & ~field_mask) | ((field << bit_pos) & field_mask);

endmodule
