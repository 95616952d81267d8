// =============================================================================
// RM_IHPSG13_1P_512x64_c2_bm_bist.sv
// Simulation model of the 512-word 64-bit SRAM macro
// =============================================================================

module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int unsigned Words = 512;
  localparam int unsigned AddrBits = $clog2(Words);
  localparam int unsigned Width = 64;

  logic                bist_select;
  logic                port_clk;
  logic                port_enable;
  logic                port_write;
  logic                port_read;
  logic [AddrBits-1:0] port_addr;
  logic [   Width-1:0] port_data;
  logic [   Width-1:0] port_mask;

  // BIST port selection
  assign bist_select = (A_BIST_EN === 1'b1);
  assign port_clk    = bist_select ? A_BIST_CLK : A_CLK;
  assign port_enable = bist_select ? A_BIST_MEN : A_MEN;
  assign port_write  = bist_select ? A_BIST_WEN : A_WEN;
  assign port_read   = bist_select ? A_BIST_REN : A_REN;
  assign port_addr   = bist_select ? A_BIST_ADDR : A_ADDR;
  assign port_data   = bist_select ? A_BIST_DIN : A_DIN;
  assign port_mask   = bist_select ? A_BIST_BM : A_BM;

  ryg_sram_model #(
      .Words(Words),
      .Width(Width)
  ) u_array (
      .clk       (port_clk),
      .enable    (port_enable),
      .write     (port_write),
      .read      (port_read),
      .addr      (port_addr),
      .write_data(port_data),
      .write_mask(port_mask),
      .read_data (A_DOUT)
  );

endmodule
