// =============================================================================
// ryg_hist_ram_formal_sva.sv
// Concurrent assertions of the histogram set proof
// =============================================================================

module ryg_hist_ram_formal_sva
  import ryg_pkg::*;
#(
    parameter  int unsigned ClearStepMax  = 8,
    parameter  int unsigned UpdateWaitMax = 6,
    localparam int unsigned StepBits      = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                      stop,
    input logic                      abort,
    input logic                      abort_past_q,
    input logic                      release_request,
    input logic       [SetCount-1:0] regs_release,
    input logic                      sweep_hist_drain,
    input logic                      sweep_hist_acquire,
    input logic                      hist_sweep_update_idle,
    input set_state_e [SetCount-1:0] set_state,
    input logic                      set_owned,
    input logic                      set_ready,
    input logic                      hist_sweep_set_index,
    input logic       [SetCount-1:0] owned_state,
    input logic       [SetCount-1:0] free_state,
    input logic                      waiting,
    input logic                      pending_q,
    input logic                      hold_q,
    input logic                      last_filled_q,
    input logic                      past_valid_q,
    input logic                      clearing_q,
    input logic       [StepBits-1:0] stall_q,
    input logic       [StepBits-1:0] idle_stall_q,
    input logic       [StepBits-1:0] update_wait_cycles_q,
    input logic       [         8:0] writes_q,

    input logic acquire_take,
    input logic acquire_set,
    input logic acquire_wait_q,
    input logic recent_set_q,
    input logic clear_active_q,
    input logic [7:0] clear_addr_q,
    input logic cleared_q,
    input logic dut_hold_q,
    input logic set_owned_q,
    input logic set_ready_q
);

  // ---------------------------------------------------------------------------
  // Reset, ownership and acquire order
  // ---------------------------------------------------------------------------
  p_reset_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    !past_valid_q |-> (&free_state) && !set_owned && !set_ready);

  p_one_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !(&owned_state));

  p_owned_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_owned == owned_state[hist_sweep_set_index]);

  p_acquire_free :
  assert property (@(posedge clk) disable iff (!rst_n) acquire_take |-> free_state[acquire_set]);

  p_acquire_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    acquire_take |-> (sweep_hist_acquire || pending_q) && !stop);

  p_acquire_lru :
  assert property (@(posedge clk) disable iff (!rst_n)
    acquire_take && (&free_state) |-> acquire_set != last_filled_q);

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  p_acquire_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting && !stop && (|free_state) |=>
      set_owned && (set_state[hist_sweep_set_index] == SetFill));

  p_clear_step :
  assert property (@(posedge clk) disable iff (!rst_n) stall_q < StepBits'(ClearStepMax));

  p_clear_step_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_stall_q < StepBits'(2));

  p_clear_update_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_wait_cycles_q <= StepBits'(UpdateWaitMax));

  p_clear_writes :
  assert property (@(posedge clk) disable iff (!rst_n) clearing_q |-> writes_q <= 9'(BinCount));

  p_clear_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    clearing_q && set_ready |-> writes_q == 9'(BinCount));

  p_ready_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_ready |-> set_state[hist_sweep_set_index] == SetFill);

  p_clear_runs :
  assert property (@(posedge clk) disable iff (!rst_n) clearing_q && !set_ready |-> clear_active_q);

  p_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) hist_sweep_update_idle |-> !clear_active_q);

  p_abort_clear :
  assert property (@(posedge clk) disable iff (!rst_n) abort && !acquire_take |=> !clear_active_q);

  p_abort_late_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_past_q && !acquire_take |=> !clear_active_q);

  // ---------------------------------------------------------------------------
  // State changes of each set
  // ---------------------------------------------------------------------------
  for (genvar set = 0; set < SetCount; set++) begin : g_set
    p_fill_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      (set_state[set] != SetFill) && !(acquire_take && (acquire_set == 1'(set))) |=>
        set_state[set] != SetFill);

    p_drain_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      (set_state[set] != SetDrain) &&
      !((set_state[set] == SetFill) && sweep_hist_drain && (recent_set_q == 1'(set))) |=>
        set_state[set] != SetDrain);

    p_owned_stay :
    assert property (@(posedge clk) disable iff (!rst_n)
      owned_state[set] && !release_request |=> owned_state[set]);

    p_owned_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
      owned_state[set] && release_request |=>
        set_state[set] == ($past(
        hold_q
    ) ? SetHeld : SetFree));

    p_held_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      (set_state[set] != SetHeld) && !(owned_state[set] && release_request && hold_q) |=>
        set_state[set] != SetHeld);

    p_held_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
      (set_state[set] == SetHeld) && !regs_release[set] |=> set_state[set] == SetHeld);

    p_held_release :
    assert property (@(posedge clk) disable iff (!rst_n)
      (set_state[set] == SetHeld) && regs_release[set] |=> set_state[set] == SetFree);

    p_free_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
      set_state[set] == SetFree |=> set_state[set] inside {SetFree, SetFill});
  end

  // ---------------------------------------------------------------------------
  // Inductive lemmas
  // ---------------------------------------------------------------------------
  l_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dut_hold_q == hold_q);

  l_last_filled :
  assert property (@(posedge clk) disable iff (!rst_n) recent_set_q == last_filled_q);

  l_owned_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|owned_state) |-> owned_state[recent_set_q]);

  l_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    acquire_wait_q |-> pending_q && !(|owned_state));

  l_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q && !set_owned |-> acquire_wait_q);

  l_set_owned :
  assert property (@(posedge clk) disable iff (!rst_n) set_owned_q == owned_state[recent_set_q]);

  l_clear_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_active_q |-> set_state[recent_set_q] == SetFill);

  l_cleared_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    cleared_q |-> set_state[recent_set_q] == SetFill);

  l_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    set_ready_q == (cleared_q && (set_state[recent_set_q] == SetFill)));

  l_clear_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    clearing_q && clear_active_q |-> writes_q == {1'b0, clear_addr_q});

  l_clear_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(clear_active_q && cleared_q));

endmodule

bind ryg_hist_ram_formal ryg_hist_ram_formal_sva #(
    .ClearStepMax (ClearStepMax),
    .UpdateWaitMax(UpdateWaitMax)
) u_sva (.*);
