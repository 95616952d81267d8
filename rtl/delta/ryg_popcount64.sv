// =============================================================================
// ryg_popcount64.sv
// Population count of one 64-bit beat
// =============================================================================

module ryg_popcount64
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input  logic [BeatBits-1:0] bits,
    output logic [ PopBits-1:0] count
);

  // Balanced adder tree, six levels
  logic [1:0] sum2 [32];
  logic [2:0] sum4 [16];
  logic [3:0] sum8 [ 8];
  logic [4:0] sum16[ 4];
  logic [5:0] sum32[ 2];

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      sum2[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    end
    for (int i = 0; i < 16; i++) begin
      sum4[i] = {1'b0, sum2[2*i]} + {1'b0, sum2[2*i+1]};
    end
    for (int i = 0; i < 8; i++) begin
      sum8[i] = {1'b0, sum4[2*i]} + {1'b0, sum4[2*i+1]};
    end
    for (int i = 0; i < 4; i++) begin
      sum16[i] = {1'b0, sum8[2*i]} + {1'b0, sum8[2*i+1]};
    end
    for (int i = 0; i < 2; i++) begin
      sum32[i] = {1'b0, sum16[2*i]} + {1'b0, sum16[2*i+1]};
    end
    count = {1'b0, sum32[0]} + {1'b0, sum32[1]};
  end

endmodule
