// =============================================================================
// ryg_sram_model.sv
// Behavioural model of a single-port SRAM macro
// =============================================================================

module ryg_sram_model #(
    parameter int unsigned Words = 1024,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = $clog2(Words)
) (
    input  logic                clk,
    input  logic                enable,
    input  logic                write,
    input  logic                read,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] write_data,
    input  logic [   Width-1:0] write_mask,
    output logic [   Width-1:0] read_data,

    input logic                bist_select,
    input logic                bist_clk,
    input logic                bist_enable,
    input logic                bist_write,
    input logic                bist_read,
    input logic [AddrBits-1:0] bist_addr,
    input logic [   Width-1:0] bist_write_data,
    input logic [   Width-1:0] bist_write_mask
);

  logic                port_bist;
  logic                port_clk;
  logic                port_enable;
  logic                port_write;
  logic                port_read;
  logic [AddrBits-1:0] port_addr;
  logic [   Width-1:0] port_data;
  logic [   Width-1:0] port_mask;

  // BIST port selection
  assign port_bist   = (bist_select === 1'b1);
  assign port_clk    = port_bist ? bist_clk : clk;
  assign port_enable = port_bist ? bist_enable : enable;
  assign port_write  = port_bist ? bist_write : write;
  assign port_read   = port_bist ? bist_read : read;
  assign port_addr   = port_bist ? bist_addr : addr;
  assign port_data   = port_bist ? bist_write_data : write_data;
  assign port_mask   = port_bist ? bist_write_mask : write_mask;

  logic [Width-1:0] memory_q    [Words];
  logic [Width-1:0] read_data_q;
  logic [Width-1:0] merged_data;
  logic             addr_known;

  assign addr_known  = !$isunknown(port_addr);
  assign merged_data = (memory_q[port_addr] & ~port_mask) | (port_data & port_mask);

  // ---------------------------------------------------------------------------
  // Access at the rising clock edge
  // ---------------------------------------------------------------------------
  // An unknown control pin or address while the macro may be enabled makes the
  // read data unknown and, for a possible write, the whole array, because the
  // macro itself gives no guarantee there.
  always @(posedge port_clk) begin
    if (port_enable === 1'b1 && port_write === 1'b1 && addr_known) begin
      memory_q[port_addr] <= merged_data;
      if (port_read === 1'b1) begin
        read_data_q <= merged_data;
      end else if (port_read !== 1'b0) begin
        read_data_q <= 'x;
      end
    end else if (port_enable === 1'b1 && port_write === 1'b0 && port_read === 1'b1 && addr_known) begin
      read_data_q <= memory_q[port_addr];
    end else if (port_enable !== 1'b0 && (port_write !== 1'b0 || port_read !== 1'b0)) begin
      read_data_q <= 'x;
      if (port_write !== 1'b0) begin
        memory_q <= '{default: 'x};
      end
    end
  end

  assign read_data = read_data_q;

endmodule
