// =============================================================================
// ryg_rrs_sched_deliv_chk.sv
// Tag table checks of the scheduler's delivery part
// =============================================================================

module ryg_rrs_sched_deliv_chk
  import ryg_rrs_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                take_valid,
    input logic [ TagBits-1:0] free_tag,
    input logic                ended_valid,
    input logic [ TagBits-1:0] ended_tag,
    input logic [TagCount-1:0] release_tags,
    input logic [TagCount-1:0] keep_tags,
    input logic [TagCount-1:0] reserved_q,
    input logic [TagCount-1:0] settle_q
);

  // The settling of tags reads the table without the take, which is right
  // only while a take reserves a free tag and every tag that settles, ends or
  // is released or kept is reserved
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !reserved_q[free_tag]);

  a_ended_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) ended_valid |-> reserved_q[ended_tag]);

  for (genvar t = 0; t < TagCount; t++) begin : g_tag
    a_settle_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) settle_q[t] |-> reserved_q[t]);

    a_release_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_tags[t] || keep_tags[t] |-> reserved_q[t]);
  end

endmodule

bind ryg_rrs_sched_deliv ryg_rrs_sched_deliv_chk u_chk (.*);
