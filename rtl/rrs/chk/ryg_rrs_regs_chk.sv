// =============================================================================
// ryg_rrs_regs_chk.sv
// Protocol and table checks of the sequencer registers
// =============================================================================

module ryg_rrs_regs_chk
  import ryg_pkg::ApbAddrBits;
  import ryg_pkg::ApbDataBits;
  import ryg_pkg::LevelBits;
  import ryg_rrs_pkg::*;
#(
    parameter int unsigned IrqCount     = 7,
    parameter int unsigned CounterCount = 9
) (
    input logic clk,
    input logic rst_n,

    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pwrite,
    input logic [ApbAddrBits-1:0] apb_paddr,
    input logic [ApbDataBits-1:0] apb_pwdata,
    input logic [            3:0] apb_pstrb,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic                   irq,

    input logic start,
    input logic access_error,
    input logic locked,
    input logic lock_busy,
    input logic cmd_hit,
    input logic write_pending_q,
    input logic regs_sched_abort,
    input logic regs_sched_restore,

    input logic                                sched_regs_history_write,
    input logic [ GroupBits-1:0]               sched_regs_history_group,
    input logic [  StepBits-1:0]               sched_regs_history_step,
    input logic [GroupCount-1:0][StepBits-1:0] regs_history,

    input logic [IrqCount-1:0] irq_status_q,
    input logic [IrqCount-1:0] irq_mask_q,
    input logic [IrqCount-1:0] irq_event,
    input logic [IrqCount-1:0] irq_clear,

    input logic                                scale_done,
    input rrs_llr_scaled_t [LlrTableCount-1:0] regs_llr_scaled,

    input logic [    GroupBits-1:0]                                levels_regs_group,
    input logic [     StepBits-1:0]                                levels_regs_step,
    input logic [   ModeLevels-1:0][ LevelBits-1:0]                regs_levels_tracked,
    input logic [   ModeLevels-1:0][ LevelBits-1:0]                regs_levels_retry,
    input logic [   GroupCount-1:0][ModeLevels-1:0][LevelBits-1:0] tracked_q,
    input logic [RetryStepsMax-1:0][ModeLevels-1:0][LevelBits-1:0] retry_q,

    input logic                                     clear_counters,
    input logic [CounterCount-1:0][CounterBits-1:0] counter_q
);

  localparam int unsigned CmdRestore = 1;
  localparam logic [ChanLlrBits-1:0] ChanLlrLow = {1'b1, {(ChanLlrBits - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  // Checked from the second cycle of a reset, because a reset that is already
  // low when simulation starts reaches the flops only on the first clock edge
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !apb_pready && !irq && !regs_sched_abort && !regs_sched_restore);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_pready);

  // Master side of the handshake
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_pready |=> apb_psel && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  a_write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_pwrite && !apb_pready |=> $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  // A refused access changes nothing
  a_error_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && access_error |=> apb_pslverr && !write_pending_q);

  // ---------------------------------------------------------------------------
  // Lock rule and commands
  // ---------------------------------------------------------------------------
  a_locked_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && apb_pwrite && locked && lock_busy |=> apb_pslverr);

  a_restore_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && apb_pwrite && cmd_hit && apb_pwdata[CmdRestore] && lock_busy |=> apb_pslverr);

  a_restore_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_sched_restore |-> $past(!lock_busy, 2));

  a_command_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_sched_abort || regs_sched_restore |-> $past(
      write_pending_q
  ));

  a_command_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_sched_abort && regs_sched_restore));

  a_command_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_sched_abort || regs_sched_restore |=> !regs_sched_abort && !regs_sched_restore);

  // ---------------------------------------------------------------------------
  // History, level reads and counters
  // ---------------------------------------------------------------------------
  a_history_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_regs_history_write |=> regs_history[$past(
      sched_regs_history_group
  )] == $past(
      sched_regs_history_step
  ));

  // The read of cycle t, taken from the tables before any write of that edge
  logic [ModeLevels-1:0][LevelBits-1:0] tracked_expect_q;
  logic [ModeLevels-1:0][LevelBits-1:0] retry_expect_q;

  always_ff @(posedge clk) begin
    tracked_expect_q <= tracked_q[levels_regs_group];
    retry_expect_q   <= retry_q[levels_regs_step];
  end

  a_tracked_read :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 regs_levels_tracked == tracked_expect_q);

  a_retry_read :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 regs_levels_retry == retry_expect_q);

  a_counter_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_counters |=> counter_q == '0);

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_mask_q));

  a_irq_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) irq_event != '0 |=> (irq_status_q & $past(
      irq_event
  )) == $past(
      irq_event
  ));

  a_irq_clear_only :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(
      irq_status_q
  ) & ~irq_status_q & ~$past(
      irq_clear
  )) == '0);

  // ---------------------------------------------------------------------------
  // Scaled LLR tables
  // ---------------------------------------------------------------------------
  logic scaled_in_range;

  always_comb begin
    scaled_in_range = 1'b1;
    for (int unsigned t = 0; t < LlrTableCount; t++) begin
      for (int unsigned d = 0; d < SoftDeltas; d++) begin
        if (regs_llr_scaled[t][d] == ChanLlrLow) begin
          scaled_in_range = 1'b0;
        end
      end
    end
  end

  a_scaled_range :
  assert property (@(posedge clk) disable iff (!rst_n) scaled_in_range);

  a_scaled_held :
  assert property (@(posedge clk) disable iff (!rst_n) !scale_done |=> $stable(regs_llr_scaled));

endmodule

bind ryg_rrs_regs ryg_rrs_regs_chk u_chk (.*);
