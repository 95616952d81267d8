// =============================================================================
// ryg_cover_writer_chk.sv
// Cover points of the result writer
// =============================================================================

module ryg_cover_writer_chk
  import ryg_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    input logic       regs_engine_abort,
    input logic       queue_wr_job_active,
    input logic       axi_awvalid,
    input logic       axi_awready,
    input logic       axi_wvalid,
    input logic       axi_wready,
    input logic       axi_wlast,
    input logic [1:0] axi_bresp,
    input logic       axi_bvalid,
    input logic       axi_bready
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned OutstandingBits = 5;
  localparam int unsigned WritesMax = 8;

  logic aw_take;
  logic w_take;
  logic b_take;

  assign aw_take = axi_awvalid && axi_awready;
  assign w_take  = axi_wvalid && axi_wready;
  assign b_take  = axi_bvalid && axi_bready;

  // Bursts whose AW transferred and whose response has not, and a W burst
  // that has started and not ended. The reset cover also takes the transfers
  // of the last cycle, which the counts show only one cycle later.
  logic [OutstandingBits-1:0] outstanding_q;
  logic                       w_open_q;
  logic                       write_traffic;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      w_open_q      <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingBits'(aw_take) - OutstandingBits'(b_take);
      if (w_take) begin
        w_open_q <= !axi_wlast;
      end
    end
  end

  assign write_traffic = (outstanding_q != '0) || w_open_q || aw_take || w_take;

  c_aw_stall :
  cover property (@(posedge clk) axi_awvalid && !axi_awready);
  c_w_stall :
  cover property (@(posedge clk) axi_wvalid && !axi_wready);
  c_writes_outstanding_max :
  cover property (@(posedge clk) outstanding_q == OutstandingBits'(WritesMax));
  c_write_error_response :
  cover property (@(posedge clk) b_take && axi_bresp[1]);
  c_abort_writes_outstanding :
  cover property (@(posedge clk) regs_engine_abort && queue_wr_job_active && (outstanding_q != '0));
  c_reset_writes_outstanding :
  cover property (@(posedge clk) $fell(rst_n) && $past(write_traffic));

endmodule

bind ryg_result_writer ryg_cover_writer_chk u_cover_chk (.*);
