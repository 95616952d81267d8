// =============================================================================
// ryg_abort_progress_formal_sva.sv
// Concurrent assertions of the abort to idle proof
// =============================================================================

module ryg_abort_progress_formal_sva
  import ryg_pkg::*;
#(
    parameter int unsigned SweepIdleMax = 16
) (
    input logic clk,
    input logic rst_n,

    input logic          timing_q,
    input logic    [5:0] since_q,
    input logic          sweep_regs_busy,
    input logic          sweep_wr_job_valid,
    input logic    [3:0] sweep_state,
    input logic          sweep_stopped,
    input status_e       sweep_status
);

  localparam logic [3:0] StateIdle = 4'd0;
  localparam logic [3:0] StateDrain = 4'd5;
  localparam logic [3:0] StateStop = 4'd8;
  localparam logic [3:0] StateJobEnd = 4'd10;

  // ---------------------------------------------------------------------------
  // Abort to idle
  // ---------------------------------------------------------------------------
  p_sweep_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    timing_q && (since_q >= 6'(SweepIdleMax)) |-> !sweep_regs_busy);

  // ---------------------------------------------------------------------------
  // Inductive lemmas
  // ---------------------------------------------------------------------------
  l_state_range :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_state <= StateJobEnd);

  l_stopped_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_stopped |-> (sweep_state == StateIdle) || (sweep_state == StateDrain)
      || (sweep_state >= StateStop));

  l_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_regs_busy == (sweep_state != StateIdle));

  l_job_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_wr_job_valid == (sweep_state == StateJobEnd));

  l_stopped_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_stopped && (sweep_state != StateIdle) |-> sweep_status != StatusOk);

endmodule

bind ryg_abort_progress_formal ryg_abort_progress_formal_sva #(
    .SweepIdleMax(SweepIdleMax)
) u_sva (.*);
