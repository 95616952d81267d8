// =============================================================================
// ryg_cover_fetch_chk.sv
// Cover points of the reference map fetch
// =============================================================================

module ryg_cover_fetch_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sweep_unit_stop,
    input logic fetch_sweep_error,
    input logic fetch_regs_busy,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic axi_rlast,
    input logic axi_rvalid,
    input logic axi_rready
);

  localparam int unsigned OutstandingBits = 4;
  localparam int unsigned ReadsMax = 4;

  logic ar_take;
  logic r_last_take;

  assign ar_take     = axi_arvalid && axi_arready;
  assign r_last_take = axi_rvalid && axi_rready && axi_rlast;

  logic [OutstandingBits-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingBits'(ar_take) - OutstandingBits'(r_last_take);
    end
  end

  c_ar_stall :
  cover property (@(posedge clk) axi_arvalid && !axi_arready);
  c_reads_outstanding_max :
  cover property (@(posedge clk) outstanding_q == OutstandingBits'(ReadsMax));
  c_read_error :
  cover property (@(posedge clk) fetch_sweep_error);
  c_fetch_stop :
  cover property (@(posedge clk) sweep_unit_stop && fetch_regs_busy);
  c_reset_reads_outstanding :
  cover property (@(posedge clk) $fell(rst_n) && $past((outstanding_q != '0) || ar_take));

endmodule

bind ryg_ref_fetch ryg_cover_fetch_chk u_cover_chk (.*);
