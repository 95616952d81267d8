// =============================================================================
// ryg_cover_chk.sv
// Cover points that span several units
// =============================================================================

module ryg_cover_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the structs they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,

    input logic                      regs_engine_abort,
    input logic                      dlt_seq_burst_busy,
    input logic                      sweep_seq_req_valid,
    input seq_req_t                  sweep_seq_req,
    input logic                      seq_sweep_req_ready,
    input set_state_e [SetCount-1:0] hist_regs_set_state
    // verilator lint_on UNUSEDSIGNAL
);

  logic read_take;
  logic both_held;

  assign read_take = sweep_seq_req_valid && seq_sweep_req_ready && (sweep_seq_req.op == SeqOpRead);
  assign both_held = (hist_regs_set_state[0] == SetHeld) && (hist_regs_set_state[1] == SetHeld);

  c_abort_in_dout :
  cover property (@(posedge clk) regs_engine_abort && dlt_seq_burst_busy);
  c_bisect_both_held :
  cover property (@(posedge clk) read_take && both_held &&
    (sweep_seq_req.ctx.order == OrderBisecting));

endmodule

bind ryg_rls_top ryg_cover_chk u_cover_chk (.*);
