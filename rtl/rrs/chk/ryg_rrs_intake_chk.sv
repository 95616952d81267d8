// =============================================================================
// ryg_rrs_intake_chk.sv
// Context and completion checks of the request intake
// =============================================================================

module ryg_rrs_intake_chk
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                     req_valid,
    input logic                     req_ready,
    input logic                     cmp_valid,
    input logic                     cmp_ready,
    input rrs_cmpl_t                cmp_entry,
    input logic                     sched_intake_hold,
    input logic                     intake_sched_start_valid,
    input logic      [ CtxBits-1:0] start_ctx,
    input logic      [CtxCount-1:0] sched_intake_done,

    // Internal state
    input logic [CtxCount-1:0] busy_q,
    input logic [CtxCount-1:0] posted_q,
    input logic [CtxCount-1:0] post_mask,
    input logic [ CtxBits-1:0] alloc_ctx,
    input logic                out_valid_q,
    input logic [ CtxBits-1:0] out_ctx_q
);

  localparam int unsigned CountBits = CtxBits + 1;

  logic                 req_fire;
  logic                 cmp_fire;
  logic [ CtxCount-1:0] alloc_mask;
  logic [ CtxCount-1:0] start_mask;
  logic [ CtxCount-1:0] release_mask;
  logic [ CtxCount-1:0] posted_once_q;
  logic [ CtxCount-1:0] started_q;
  logic [CountBits-1:0] in_flight_q;

  assign req_fire     = req_valid && req_ready;
  assign cmp_fire     = cmp_valid && cmp_ready;
  assign alloc_mask   = req_fire ? (CtxCount'(1) << alloc_ctx) : '0;
  assign start_mask   = intake_sched_start_valid ? (CtxCount'(1) << start_ctx) : '0;
  assign release_mask = cmp_fire ? (CtxCount'(1) << out_ctx_q) : '0;

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_once_q <= '0;
      started_q     <= '0;
      in_flight_q   <= '0;
    end else begin
      posted_once_q <= (posted_once_q | post_mask) & ~alloc_mask;
      started_q     <= (started_q | start_mask) & ~alloc_mask;
      in_flight_q   <= in_flight_q + CountBits'(req_fire) - CountBits'(cmp_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_cmp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && !cmp_ready |=> cmp_valid && $stable(
      cmp_entry
  ));

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_ready |-> (busy_q != '1) && !sched_intake_hold);

  a_cmp_busy :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q |-> busy_q[out_ctx_q]);

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    intake_sched_start_valid |-> busy_q[start_ctx] &&
      !posted_once_q[start_ctx]);

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_fire |-> !busy_q[alloc_ctx]);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) CountBits'($countones(
      busy_q
  )) == in_flight_q);

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_fire |=> !busy_q[$past(out_ctx_q)]);

  for (genvar ctx = 0; ctx < CtxCount; ctx++) begin : g_ctx
    a_post_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      post_mask[ctx] |-> busy_q[ctx] && !posted_once_q[ctx]);

    a_done_started :
    assert property (@(posedge clk) disable iff (!rst_n) sched_intake_done[ctx] |-> started_q[ctx]);

    a_posted_busy :
    assert property (@(posedge clk) disable iff (!rst_n) posted_q[ctx] |-> busy_q[ctx]);

    a_release_posted :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_mask[ctx] |-> posted_once_q[ctx] && !posted_q[ctx]);
  end

endmodule

bind ryg_rrs_intake ryg_rrs_intake_chk u_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .req_valid               (req_valid),
    .req_ready               (req_ready),
    .cmp_valid               (cmp_valid),
    .cmp_ready               (cmp_ready),
    .cmp_entry               (cmp_entry),
    .sched_intake_hold       (sched_intake_hold),
    .intake_sched_start_valid(intake_sched_start_valid),
    .start_ctx               (intake_sched_start.ctx),
    .sched_intake_done       (sched_intake_done),
    .busy_q                  (busy_q),
    .posted_q                (posted_q),
    .post_mask               (post_mask),
    .alloc_ctx               (alloc_ctx),
    .out_valid_q             (out_valid_q),
    .out_ctx_q               (out_ctx_q)
);
