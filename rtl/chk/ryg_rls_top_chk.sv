// =============================================================================
// ryg_rls_top_chk.sv
// Abort flush checks across the units
// =============================================================================

module ryg_rls_top_chk (
    input logic clk,
    input logic rst_sync_n,

    input logic       regs_engine_abort,
    input logic       queue_wr_job_active,
    input logic       wr_queue_cmpl_valid,
    input logic [3:0] queue_regs_desc_count,
    input logic       phy_flush
);

  // ---------------------------------------------------------------------------
  // Abort classes
  // ---------------------------------------------------------------------------
  // A job whose completion is posted in the abort cycle keeps its status, so
  // it no longer counts as running there.
  logic job_running;
  logic abort_flushes;
  logic abort_idle;

  assign job_running = queue_wr_job_active && !wr_queue_cmpl_valid;
  assign abort_flushes = regs_engine_abort && (job_running || (queue_regs_desc_count != '0));
  assign abort_idle = regs_engine_abort && !job_running && (queue_regs_desc_count == '0);

  // ---------------------------------------------------------------------------
  // One flush per abort
  // ---------------------------------------------------------------------------
  // A flush already due serves the abort in its own cycle or the next, and its
  // own flush comes two cycles after it. A later abort that still finds a job
  // active or queued after that flush gets a flush of its own.
  logic abort_unserved_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      abort_unserved_q <= 1'b0;
    end else if (phy_flush) begin
      abort_unserved_q <= 1'b0;
    end else if (abort_flushes) begin
      abort_unserved_q <= 1'b1;
    end
  end

  a_abort_flush :
  assert property (@(posedge clk) disable iff (!rst_sync_n) abort_flushes |-> ##[0:2] phy_flush);

  // No further flush up to eight cycles after the abort, unless a later abort asked for it
  a_abort_flush_once_due :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    abort_flushes && phy_flush |=> (!phy_flush || abort_unserved_q) [* 8]);

  a_abort_flush_once_early :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    abort_flushes && !phy_flush ##1 phy_flush |=> (!phy_flush || abort_unserved_q) [* 7]);

  a_abort_flush_once_late :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    abort_flushes && !phy_flush ##1 !phy_flush ##1 phy_flush
      |=> (!phy_flush || abort_unserved_q) [* 6]);

  a_idle_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_sync_n) abort_idle |=> !phy_flush [* 2]);

endmodule

bind ryg_rls_top ryg_rls_top_chk u_top_chk (.*);
