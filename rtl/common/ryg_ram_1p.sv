// =============================================================================
// ryg_ram_1p.sv
// Single-port RAM wrapper with per-bit write mask
// =============================================================================

module ryg_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                enable,
    input  logic                write,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] write_data,
    input  logic [   Width-1:0] write_mask,
    output logic [   Width-1:0] read_data
);

`ifdef RYG_SRAM_MACROS
  localparam int unsigned MacroMinBits = 4096;
  localparam bit UseMacros = (Depth * Width > MacroMinBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
`ifdef RYG_SRAM_MACROS
    localparam int unsigned MacroWidth = 64;
    // -------------------------------------------------------------------------
    // Macro tiling: full 1024-word rows, then one shorter row for the rest
    // -------------------------------------------------------------------------
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned FullRows = Depth / 1024;
    localparam int unsigned TailDepth = Depth % 1024;
    localparam int unsigned Rows = FullRows + ((TailDepth != 0) ? 1 : 0);
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned RowSlots = (Rows > 1) ? 2 ** RowBits : 1;
    localparam int unsigned PadWidth = Columns * MacroWidth;

    logic [PadWidth-1:0]               data_pad;
    logic [PadWidth-1:0]               mask_pad;
    logic [RowSlots-1:0][PadWidth-1:0] row_read_data;
    logic [ RowBits-1:0]               row_select;

    assign data_pad = PadWidth'(write_data);
    assign mask_pad = PadWidth'(write_mask);

    if (Depth > 1024) begin : g_row_decode
      assign row_select = RowBits'(addr[AddrBits-1:10]);
    end else begin : g_row_single
      assign row_select = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam int unsigned RowDepth = (row < FullRows) ? 1024 : TailDepth;
      localparam int unsigned RowAddrBits = $clog2(RowDepth);
      for (genvar column = 0; column < Columns; column++) begin : g_column
        ryg_sram_macro #(
            .Depth(RowDepth)
        ) u_macro (
            .clk       (clk),
            .enable    (enable && (row_select == RowBits'(row))),
            .write     (write),
            .addr      (addr[RowAddrBits-1:0]),
            .write_data(data_pad[column*MacroWidth+:MacroWidth]),
            .write_mask(mask_pad[column*MacroWidth+:MacroWidth]),
            .read_data (row_read_data[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    // Row slots past the last row read zero, so every row select is defined
    for (genvar row = Rows; row < RowSlots; row++) begin : g_row_spare
      assign row_read_data[row] = '0;
    end

    if (Rows > 1) begin : g_row_mux
      logic [RowBits-1:0] row_select_q;

      always_ff @(posedge clk) begin
        if (enable && !write) begin
          row_select_q <= row_select;
        end
      end

      assign read_data = row_read_data[row_select_q][Width-1:0];
    end else begin : g_row_one
      assign read_data = row_read_data[0][Width-1:0];
    end
`endif
  end else begin : g_flops
    // -------------------------------------------------------------------------
    // Behavioural array
    // -------------------------------------------------------------------------
    // The array spans every address, and an address past the last entry of a
    // depth that is not a power of two writes nothing and reads zero.
    localparam int unsigned Entries = 2 ** AddrBits;

    logic [Width-1:0] memory_q      [Entries];
    logic [Width-1:0] read_data_q;
    logic             addr_in_range;

    assign addr_in_range = (32'(addr) < Depth);

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write && addr_in_range) begin
          memory_q[addr] <= (memory_q[addr] & ~write_mask) | (write_data & write_mask);
        end else if (!write) begin
          read_data_q <= addr_in_range ? memory_q[addr] : '0;
        end
      end
    end

    assign read_data = read_data_q;
  end

endmodule
