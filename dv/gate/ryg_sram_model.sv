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
    output logic [   Width-1:0] read_data
);

  logic [Width-1:0] memory_q[Words];
  logic [Width-1:0] read_data_q;
  logic [Width-1:0] merged_data;

  assign merged_data = (memory_q[addr] & ~write_mask) | (write_data & write_mask);

  // ---------------------------------------------------------------------------
  // Access at the rising clock edge
  // ---------------------------------------------------------------------------
  // An unknown control pin or address while the macro may be enabled makes the
  // read data unknown and, for a possible write, the whole array, because the
  // macro itself gives no guarantee there.
  always @(posedge clk) begin
    if (enable === 1'b1 && write === 1'b1 && !$isunknown(addr)) begin
      memory_q[addr] <= merged_data;
      if (read === 1'b1) begin
        read_data_q <= merged_data;
      end else if (read !== 1'b0) begin
        read_data_q <= 'x;
      end
    end else if (enable === 1'b1 && write === 1'b0 && read === 1'b1 && !$isunknown(addr)) begin
      read_data_q <= memory_q[addr];
    end else if (enable !== 1'b0 && (write !== 1'b0 || read !== 1'b0)) begin
      read_data_q <= 'x;
      if (write !== 1'b0) begin
        memory_q <= '{default: 'x};
      end
    end
  end

  assign read_data = read_data_q;

endmodule
