// =============================================================================
// ryg_ram_1p_chk.sv
// Address range check of the single-port RAM wrapper
// =============================================================================

module ryg_ram_1p_chk #(
    parameter int unsigned Depth = 256,
    parameter int unsigned AddrBits = 8
) (
    input logic                clk,
    input logic                enable,
    input logic [AddrBits-1:0] addr
);

  // Every access stays below Depth, also where the address field could pass it
  a_addr_in_range :
  assert property (@(posedge clk) enable |-> 32'(addr) < Depth);

endmodule

bind ryg_ram_1p ryg_ram_1p_chk #(
    .Depth   (Depth),
    .AddrBits(AddrBits)
) u_chk (
    .clk   (clk),
    .enable(enable),
    .addr  (addr)
);
