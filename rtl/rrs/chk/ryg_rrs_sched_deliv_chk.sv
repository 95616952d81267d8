// =============================================================================
// ryg_rrs_sched_deliv_chk.sv
// Tag table checks of the scheduler's delivery part
// =============================================================================

module ryg_rrs_sched_deliv_chk
  import ryg_rrs_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [TagCount-1:0] release_tags,
    input logic [TagCount-1:0] keep_tags,
    input logic [TagCount-1:0] reserved_q,
    input logic [TagCount-1:0] settle_q
);

  // Settling reads the table without the cycle's take. Besides a take of a
  // free tag and a last beat on a reserved one, which the scheduler checker
  // asserts, that needs every tag that settles or is released or kept to be
  // reserved.
  for (genvar t = 0; t < TagCount; t++) begin : g_tag
    a_settle_reserved :
    assert property (@(posedge clk) disable iff (!rst_n) settle_q[t] |-> reserved_q[t]);

    a_release_reserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_tags[t] || keep_tags[t] |-> reserved_q[t]);
  end

endmodule

bind ryg_rrs_sched_deliv ryg_rrs_sched_deliv_chk u_chk (.*);
