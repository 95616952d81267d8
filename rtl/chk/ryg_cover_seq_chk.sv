// =============================================================================
// ryg_cover_seq_chk.sv
// Cover points of the command sequencer
// =============================================================================

module ryg_cover_seq_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the structs they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    input logic     sweep_seq_req_valid,
    input seq_req_t sweep_seq_req,
    input logic     seq_sweep_req_ready,
    input logic     seq_sweep_timeout,
    input logic     seq_sweep_restore_timeout,
    input logic     sweep_unit_stop,
    input logic     phy_cmd_valid,
    input logic     phy_cmd_ready,
    input logic     phy_flush,
    input logic     dlt_seq_burst_busy,
    input logic     seq_regs_dout_hold,
    input logic     seq_regs_restore_pending,
    input logic     regs_seq_restore_discard,
    input logic     walk_active_q,
    input logic     walk_restore
    // verilator lint_on UNUSEDSIGNAL
);

  logic start_take;

  assign start_take = sweep_seq_req_valid && seq_sweep_req_ready &&
      (sweep_seq_req.op == SeqOpStart);

  c_timeout_entry :
  cover property (@(posedge clk) seq_sweep_timeout && !dlt_seq_burst_busy);
  c_timeout_burst :
  cover property (@(posedge clk) seq_sweep_timeout && dlt_seq_burst_busy);
  c_restore_timeout :
  cover property (@(posedge clk) seq_sweep_restore_timeout);
  c_restore_at_start :
  cover property (@(posedge clk) start_take && seq_regs_restore_pending);
  c_discard_restore :
  cover property (@(posedge clk) regs_seq_restore_discard && seq_regs_restore_pending);
  c_flush_withdraws_entry :
  cover property (@(posedge clk) rst_n && phy_flush && $past(phy_cmd_valid && !phy_cmd_ready));
  c_stop_in_restore :
  cover property (@(posedge clk) sweep_unit_stop && walk_active_q && walk_restore);
  c_dout_hold :
  cover property (@(posedge clk) seq_regs_dout_hold);

endmodule

bind ryg_cmd_seq ryg_cover_seq_chk u_cover_chk (.*);
