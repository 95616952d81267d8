// =============================================================================
// ryg_rrs_top_chk.sv
// Port rules of the sequencer top
// =============================================================================

module ryg_rrs_top_chk
  import ryg_pkg::phy_entry_t;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_sync_n,

    input logic       phy_cmd_valid,
    input logic       phy_cmd_ready,
    input phy_entry_t phy_cmd_entry,
    input logic       phy_flush,
    input logic       phy_data_ready,

    input logic      req_valid,
    input logic      req_ready,
    input logic      cmp_valid,
    input logic      cmp_ready,
    input rrs_cmpl_t cmp_entry,

    input logic               llr_valid,
    input logic               llr_last,
    input logic               llr_aborted,
    input logic [TagBits-1:0] llr_tag,
    input logic               llr_link_up,
    input logic               vrd_ready
);

  logic delivery_open_q;
  logic [TagBits-1:0] delivery_tag_q;

  // ---------------------------------------------------------------------------
  // Outputs in reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_sync_n |-> !phy_cmd_valid && phy_flush && !phy_data_ready && !req_ready && !cmp_valid
                    && !llr_valid && !llr_link_up && !vrd_ready);

  // The ready and link flops leave reset one cycle after the synchronizer
  a_ready_outside_reset :
  assert property (@(posedge clk) disable iff (!rst_sync_n) $past(
      rst_sync_n
  ) |-> phy_data_ready && vrd_ready && llr_link_up);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_phy_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    phy_cmd_valid && !phy_cmd_ready && !phy_flush ##1 !phy_flush |->
      phy_cmd_valid && $stable(
      phy_cmd_entry
  ));

  a_phy_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_sync_n) phy_flush |-> !phy_cmd_valid);

  a_cmp_hold :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    cmp_valid && !cmp_ready |=> cmp_valid && $stable(
      cmp_entry
  ));

  // ---------------------------------------------------------------------------
  // LLR stream
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      delivery_open_q <= 1'b0;
      delivery_tag_q  <= '0;
    end else if (llr_valid) begin
      delivery_open_q <= !llr_last;
      delivery_tag_q  <= llr_tag;
    end
  end

  a_llr_tag_stable :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    llr_valid && delivery_open_q |-> llr_tag == delivery_tag_q);

  a_llr_aborted_last :
  assert property (@(posedge clk) disable iff (!rst_sync_n) llr_valid && llr_aborted |-> llr_last);

  c_req_wait :
  cover property (@(posedge clk) disable iff (!rst_sync_n) req_valid && !req_ready);

endmodule

bind ryg_rrs_top ryg_rrs_top_chk u_top_chk (
    .clk           (clk),
    .rst_sync_n    (rst_sync_n),
    .phy_cmd_valid (phy_cmd_valid),
    .phy_cmd_ready (phy_cmd_ready),
    .phy_cmd_entry (phy_cmd_entry),
    .phy_flush     (phy_flush),
    .phy_data_ready(phy_data_ready),
    .req_valid     (req_valid),
    .req_ready     (req_ready),
    .cmp_valid     (cmp_valid),
    .cmp_ready     (cmp_ready),
    .cmp_entry     (cmp_entry),
    .llr_valid     (llr_valid),
    .llr_last      (llr_last),
    .llr_aborted   (llr_aborted),
    .llr_tag       (llr_tag),
    .llr_link_up   (llr_link_up),
    .vrd_ready     (vrd_ready)
);
