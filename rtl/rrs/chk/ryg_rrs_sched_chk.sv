// =============================================================================
// ryg_rrs_sched_chk.sv
// Ownership, operation and delivery checks of the scheduler
// =============================================================================

module ryg_rrs_sched_chk
  import ryg_rrs_pkg::*;
  import ryg_rrs_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports, of which only a few struct fields are checked
    // verilator lint_off UNUSEDSIGNAL
    input logic                        intake_sched_start_valid,
    input rrs_start_t                  intake_sched_start,
    input logic         [CtxCount-1:0] sched_intake_done,
    input logic                        sched_intake_hold,
    input logic                        sched_levels_op_valid,
    input logic                        levels_sched_op_ready,
    input rrs_op_t                     sched_levels_op,
    input logic         [DieCount-1:0] sched_levels_invalidate,
    input logic                        sched_cmd_flush,
    input logic                        cmd_sched_op_done_valid,
    input rrs_op_done_t                cmd_sched_op_done,
    input logic                        vrd_valid,
    input logic                        vrd_ready,
    input logic                        llr_valid,
    input logic                        llr_last,
    input logic         [ TagBits-1:0] llr_tag,

    // Internal state
    input ctx_view_t    [CtxCount-1:0] views,
    input logic                        op_valid_q,
    input logic                        op_busy_q,
    // verilator lint_off UNUSEDSIGNAL
    input rrs_op_t                     op_q,
    input rrs_verdict_t                verdict_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        op_load,
    input logic                        flush_now,
    input logic         [DieCount-1:0] known_q,
    input logic                        pick_valid,
    input pick_class_e                 pick_class,
    input logic         [ CtxBits-1:0] pick_ctx,
    input logic         [CtxCount-1:0] pick_dout,
    input logic         [CtxCount-1:0] pick_read,
    input logic                        take_valid,
    input logic                        credit_ok,
    input logic                        tag_ok,
    input logic         [TagCount-1:0] tags_reserved,
    input logic         [ TagBits-1:0] free_tag,
    input logic                        match_valid,
    input logic                        aborting_q,
    input logic                        abort_start
);

  localparam int unsigned AbortLimit = 32;
  localparam int unsigned AbortCountBits = 6;

  logic [      DieCount-1:0][CtxCount-1:0] owners;
  logic [      TagCount-1:0][CtxCount-1:0] tag_holders;
  logic [      CtxCount-1:0]               started_q;
  logic [      TagCount-1:0]               sent_q;
  logic [AbortCountBits-1:0]               abort_count_q;

  always_comb begin
    owners      = '0;
    tag_holders = '0;
    for (int c = 0; c < CtxCount; c++) begin
      if (ctx_owns(views[c].phase)) owners[views[c].die][c] = 1'b1;
      if (views[c].tag_valid) tag_holders[views[c].tag][c] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership and tags
  // ---------------------------------------------------------------------------
  for (genvar d = 0; d < DieCount; d++) begin : g_die
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(owners[d]));
  end

  for (genvar t = 0; t < TagCount; t++) begin : g_tag
    a_one_holder :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tag_holders[t]));

    a_held_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) (|tag_holders[t]) |-> tags_reserved[t]);
  end

  // The context table takes the pick as one strobe per context
  a_pick_dout :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_dout == ((pick_valid && pick_class == PickDataOut) ? CtxCount'(1) << pick_ctx : '0));

  a_pick_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_read == ((pick_valid && pick_class == PickRead) ? CtxCount'(1) << pick_ctx : '0));

  a_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_valid |-> credit_ok && tag_ok && !tags_reserved[free_tag]);

  // ---------------------------------------------------------------------------
  // Delivery ends
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      if (take_valid) sent_q[free_tag] <= 1'b0;
      if (llr_valid && llr_last) sent_q[llr_tag] <= 1'b1;
    end
  end

  a_sent_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid && llr_last |-> tags_reserved[llr_tag]);

  a_match_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |-> sent_q[verdict_q.tag]);

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_levels_op_valid && !levels_sched_op_ready && !flush_now |=>
      sched_levels_op_valid && $stable(
      sched_levels_op
  ));

  a_op_single :
  assert property (@(posedge clk) disable iff (!rst_n) op_load |-> !op_busy_q);

  a_op_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid_q |-> op_busy_q);

  a_op_known_die :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_levels_op_valid && sched_levels_op.kind != OpPoll |-> known_q[sched_levels_op.die]);

  a_op_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_levels_op_valid && sched_levels_op.kind inside {OpRead, OpDataOut} |->
      ctx_owns(
      views[sched_levels_op.ctx].phase
  ) && views[sched_levels_op.ctx].die == sched_levels_op.die);

  a_done_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_sched_op_done_valid && op_busy_q && !op_valid_q |->
      cmd_sched_op_done.kind == op_q.kind && cmd_sched_op_done.die == op_q.die &&
      cmd_sched_op_done.ctx == op_q.ctx);

  a_flush_invalidates :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_cmd_flush |-> (|sched_levels_invalidate));

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      started_q <= started_q & ~sched_intake_done;
      if (intake_sched_start_valid) started_q[intake_sched_start.ctx] <= 1'b1;
    end
  end

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_sched_start_valid |-> !started_q[intake_sched_start.ctx]);

  for (genvar c = 0; c < CtxCount; c++) begin : g_ctx
    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) sched_intake_done[c] |-> started_q[c]);
  end

  a_verdict_ready :
  assert property (@(posedge clk) disable iff (!rst_n) vrd_ready);

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_count_q <= '0;
    end else if (abort_start) begin
      abort_count_q <= AbortCountBits'(1);
    end else if (aborting_q && abort_count_q != '1) begin
      abort_count_q <= abort_count_q + 1'b1;
    end else if (!aborting_q) begin
      abort_count_q <= '0;
    end
  end

  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    aborting_q |-> abort_count_q <= AbortCountBits'(AbortLimit));

  a_abort_hold :
  assert property (@(posedge clk) disable iff (!rst_n) aborting_q |-> sched_intake_hold);

endmodule

bind ryg_rrs_sched ryg_rrs_sched_chk u_chk (.*);
