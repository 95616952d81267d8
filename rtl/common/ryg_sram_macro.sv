// =============================================================================
// ryg_sram_macro.sv
// One IHP SG13G2 single-port 64-bit SRAM macro
// =============================================================================

module ryg_sram_macro #(
    parameter int unsigned Depth = 1024,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                clk,
    input  logic                enable,
    input  logic                write,
    input  logic [AddrBits-1:0] addr,
    input  logic [        63:0] write_data,
    input  logic [        63:0] write_mask,
    output logic [        63:0] read_data
);

  // BIST port held idle, delay setting tied as the macro datasheet recommends
  if (Depth == 1024) begin : g_1024
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (enable),
        .A_WEN      (enable && write),
        .A_REN      (enable && !write),
        .A_ADDR     (addr),
        .A_DIN      (write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (read_data),
        .A_BM       (write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 512) begin : g_512
    RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (enable),
        .A_WEN      (enable && write),
        .A_REN      (enable && !write),
        .A_ADDR     (addr),
        .A_DIN      (write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (read_data),
        .A_BM       (write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (Depth == 256) begin : g_256
    RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
        .A_CLK      (clk),
        .A_MEN      (enable),
        .A_WEN      (enable && write),
        .A_REN      (enable && !write),
        .A_ADDR     (addr),
        .A_DIN      (write_data),
        .A_DLY      (1'b1),
        .A_DOUT     (read_data),
        .A_BM       (write_mask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_unsupported
    $error("ryg_sram_macro: no IHP macro of depth %0d", Depth);
  end

endmodule
