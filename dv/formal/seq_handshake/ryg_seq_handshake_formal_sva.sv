// =============================================================================
// ryg_seq_handshake_formal_sva.sv
// Concurrent assertions of the sequencer handshake proof
// =============================================================================

module ryg_seq_handshake_formal_sva
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic       stop,
    input logic       phy_valid,
    input logic       phy_ready,
    input phy_entry_t phy_entry,
    input logic       phy_flush,
    input logic       credit,
    input logic       dout_start,
    input read_ctx_t  ctx,

    // History and design state
    input logic dout_presented,
    input logic dout_new,
    input logic held,
    input logic ready_q,
    input logic idle_q,
    input logic walk_active_q,
    input logic out_valid_q,
    input logic flush_q,
    input logic out_request_last
);

  // ---------------------------------------------------------------------------
  // Entry handshake
  // ---------------------------------------------------------------------------
  p_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_valid && !phy_ready |=> phy_flush || (phy_valid && $stable(
      phy_entry
  )));

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  p_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) phy_flush |-> !phy_valid);

  p_flush_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> phy_flush);

  p_flush_no_dout :
  assert property (@(posedge clk) disable iff (!rst_n) phy_flush |-> !dout_start);

  // ---------------------------------------------------------------------------
  // Read credit and DOUT
  // ---------------------------------------------------------------------------
  p_dout_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dout_new |-> $past(credit));

  p_dout_own_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dout_start |=> !dout_new);

  p_dout_context :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 dout_new |-> ctx == $past(ctx, 2));

  p_dout_context_held :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dout_presented && held |-> $stable(ctx));

  p_dout_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    dout_start == (dout_presented && phy_ready && !stop));

  // ---------------------------------------------------------------------------
  // Inductive lemmas
  // ---------------------------------------------------------------------------
  l_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q |-> idle_q);

  l_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q |-> !walk_active_q && !out_valid_q);

  l_last_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_q && out_request_last |-> !walk_active_q);

  l_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_q == phy_valid);

  l_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q == phy_flush);

endmodule

bind ryg_seq_handshake_formal ryg_seq_handshake_formal_sva u_sva (.*);
