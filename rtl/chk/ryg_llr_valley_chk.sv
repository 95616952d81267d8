// =============================================================================
// ryg_llr_valley_chk.sv
// Handshake and sequencing checks of the LLR unit
// =============================================================================

module ryg_llr_valley_chk
  import ryg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sweep_unit_stop,
    input logic                   sweep_llr_start,
    input logic                   llr_sweep_done,
    input logic                   llr_hist_read_valid,
    input logic                   hist_llr_read_ready,
    input logic [BinAddrBits-1:0] llr_hist_read_bin,
    input logic                   hist_llr_read_data_valid,
    input logic                   llr_result_valid,
    input logic                   llr_regs_busy,
    input logic [            2:0] outstanding_q
);

  localparam int unsigned OutstandingMax = 4;
  localparam int unsigned StopLimit = 32;
  localparam int unsigned AgeBits = 6;

  // Bin reads
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (llr_hist_read_valid && !hist_llr_read_ready && !sweep_unit_stop)
    |=> llr_hist_read_valid && $stable(
      llr_hist_read_bin
  ));

  a_read_bin_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_hist_read_valid |-> llr_hist_read_bin <= BinAddrBits'(AboveBin));

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= 3'(OutstandingMax));

  a_no_orphan_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_llr_read_data_valid |-> outstanding_q != '0);

  a_idle_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) !llr_regs_busy |-> !llr_hist_read_valid);

  // Start and completion
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_llr_start |-> !llr_regs_busy);

  a_done_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) llr_sweep_done |-> llr_result_valid);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) llr_sweep_done |=> !llr_sweep_done);

  // Abort
  logic               stopped_q;
  logic [AgeBits-1:0] stop_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q  <= 1'b0;
      stop_age_q <= '0;
    end else if (sweep_llr_start || !llr_regs_busy) begin
      stopped_q  <= 1'b0;
      stop_age_q <= '0;
    end else if (sweep_unit_stop && !stopped_q) begin
      stopped_q  <= 1'b1;
      stop_age_q <= AgeBits'(1);
    end else if (stopped_q && (stop_age_q != '1)) begin
      stop_age_q <= stop_age_q + 1'b1;
    end
  end

  // A stopped pass issues no further bin read and is idle within the abort budget
  a_stop_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) stopped_q |-> !llr_hist_read_valid);

  a_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stop_age_q < AgeBits'(StopLimit));

endmodule

bind ryg_llr_valley ryg_llr_valley_chk u_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sweep_unit_stop         (sweep_unit_stop),
    .sweep_llr_start         (sweep_llr_start),
    .llr_sweep_done          (llr_sweep_done),
    .llr_hist_read_valid     (llr_hist_read_valid),
    .hist_llr_read_ready     (hist_llr_read_ready),
    .llr_hist_read_bin       (llr_hist_read_bin),
    .hist_llr_read_data_valid(hist_llr_read_data_valid),
    .llr_result_valid        (llr_wr_result.valid),
    .llr_regs_busy           (llr_regs_busy),
    .outstanding_q           (outstanding_q)
);
