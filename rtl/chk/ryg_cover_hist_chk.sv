// =============================================================================
// ryg_cover_hist_chk.sv
// Cover points of the histogram sets
// =============================================================================

module ryg_cover_hist_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the structs they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,

    input logic                           sweep_unit_stop,
    input logic                           regs_engine_abort,
    input logic                           abort_q,
    input logic            [SetCount-1:0] regs_hist_release,
    input logic                           regs_hist_read_valid,
    input hist_host_addr_t                regs_hist_read_addr,
    input set_state_e      [SetCount-1:0] set_state_q,
    input logic                           acquire_wait_q,
    input logic                           clear_active_q,
    input logic                           owned_release,
    input logic                           hold_q,
    input logic                           recent_set_q,
    input logic                           rmw_valid_s3_q,
    input logic                           rmw_saturate_s3_q,
    input bin_pair_t                      rmw_sum_s3_q,
    input logic                           rmw_busy,
    input hist_update_t                   rmw_update_q,
    input logic                           rmw_set_q,
    input logic                           apb_pending_q,
    input hist_host_addr_t                apb_addr_q
    // verilator lint_on UNUSEDSIGNAL
);

  // ---------------------------------------------------------------------------
  // Saturation
  // ---------------------------------------------------------------------------
  c_hist_saturate :
  cover property (@(posedge clk) rmw_valid_s3_q && rmw_saturate_s3_q);
  c_hist_exact_max :
  cover property (@(posedge clk) rmw_valid_s3_q && !rmw_saturate_s3_q &&
    ((rmw_sum_s3_q.a == BinMax) || (rmw_sum_s3_q.b == BinMax)));

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  c_hist_acquire_wait :
  cover property (@(posedge clk) acquire_wait_q);
  c_hist_acquire_cancel :
  cover property (@(posedge clk) acquire_wait_q && sweep_unit_stop);
  c_hist_clear_stop :
  cover property (@(posedge clk) clear_active_q && sweep_unit_stop);
  c_hist_clear_error_stop :
  cover property (@(posedge clk) clear_active_q && sweep_unit_stop && !regs_engine_abort &&
    !abort_q);
  c_hist_clear_abort :
  cover property (@(posedge clk) clear_active_q && regs_engine_abort);
  c_hist_release_held :
  cover property (@(posedge clk) (regs_hist_release[0] && (set_state_q[0] == SetHeld)) ||
    (regs_hist_release[1] && (set_state_q[1] == SetHeld)));
  c_hist_release_not_held :
  cover property (@(posedge clk) (regs_hist_release[0] && (set_state_q[0] != SetHeld)) ||
    (regs_hist_release[1] && (set_state_q[1] != SetHeld)));
  c_hist_release_meets_hold :
  cover property (@(posedge clk) owned_release && hold_q && regs_hist_release[recent_set_q]);

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  c_hist_read_fill :
  cover property (@(posedge clk) regs_hist_read_valid &&
    (set_state_q[regs_hist_read_addr.set_index] == SetFill));
  c_hist_read_meets_update :
  cover property (@(posedge clk) apb_pending_q && rmw_busy &&
    (apb_addr_q.set_index == rmw_set_q) && (apb_addr_q.bin == rmw_update_q.bin));

endmodule

bind ryg_hist_ram ryg_cover_hist_chk u_cover_chk (.*);
