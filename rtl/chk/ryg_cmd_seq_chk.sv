// =============================================================================
// ryg_cmd_seq_chk.sv
// Handshake and walker checks of the command sequencer
// =============================================================================

module ryg_cmd_seq_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic              regs_seq_table_read_valid,
    input logic              seq_regs_table_read_data_valid,
    input logic       [31:0] regs_seq_watchdog,
    input logic              sweep_seq_req_valid,
    input seq_req_t          sweep_seq_req,
    input logic              seq_sweep_req_ready,
    input logic              seq_sweep_idle,
    input logic              seq_sweep_timeout,
    input logic              seq_sweep_restore_timeout,
    input logic              sweep_unit_stop,
    input logic              phy_cmd_valid,
    input logic              phy_cmd_ready,
    input phy_entry_t        phy_cmd_entry,
    input logic              phy_flush,
    input logic              dlt_seq_credit,
    input logic              seq_dlt_dout_start,
    input read_ctx_t         seq_dlt_ctx,
    input logic              dlt_seq_burst_busy,
    input logic              dlt_seq_beat,
    input logic              seq_regs_busy,
    input logic              seq_regs_dout_hold,

    // Internal state
    input logic      req_accept,
    input logic      walk_active_q,
    input tpl_kind_e walk_kind,
    input logic      walk_is_dout,
    input logic      out_fire,
    input logic      out_change,
    input logic      out_restore_last,
    input logic      setup_restore_empty,
    input logic      pending_valid,
    input logic      regs_seq_restore_discard
);

  localparam logic [2:0] KindReserved = 3'd7;

  logic [2:0] entry_kind;
  logic       dout_presented;

  assign entry_kind = phy_cmd_entry.kind;
  assign dout_presented = phy_cmd_valid && (phy_cmd_entry.kind == PhyDout);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_phy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid && !phy_cmd_ready && !sweep_unit_stop |=>
      phy_cmd_valid && $stable(
      phy_cmd_entry
  ));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_seq_req_valid && !seq_sweep_req_ready && !sweep_unit_stop |=>
      sweep_unit_stop || (sweep_seq_req_valid && $stable(
      sweep_seq_req
  )));

  a_accept_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_accept |-> !phy_cmd_valid && !walk_active_q);

  a_table_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_table_read_valid |=> seq_regs_table_read_data_valid);

  a_table_read_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
    !regs_seq_table_read_valid |=> !seq_regs_table_read_data_valid);

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  a_flush_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) phy_flush |-> !phy_cmd_valid);

  a_stop_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_unit_stop |=> phy_flush && !phy_cmd_valid && seq_sweep_idle);

  a_flush_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_unit_stop |=> !phy_flush);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  a_kind_defined :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid |-> entry_kind != KindReserved);

  a_walker_on_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_active_q |-> (walk_kind != TplEnd) && (walk_kind <= TplDout));

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && walk_active_q && !walk_is_dout && !sweep_unit_stop |=> phy_cmd_valid);

  // ---------------------------------------------------------------------------
  // Read credit and DOUT
  // ---------------------------------------------------------------------------
  a_dout_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dout_presented |-> dlt_seq_credit);

  // A DOUT newly presented takes credit that was high, for its own context, in
  // the cycle before, and never the credit of a DOUT that transferred then
  logic entry_held_q;
  logic dout_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_held_q <= 1'b0;
    end else begin
      entry_held_q <= phy_cmd_valid && !phy_cmd_ready;
    end
  end

  assign dout_new = dout_presented && !entry_held_q;

  a_dout_new_credit :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 dout_new |-> $past(
      dlt_seq_credit
  ) && !$past(
      seq_dlt_dout_start
  ));

  a_dout_new_context :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 dout_new |-> seq_dlt_ctx == $past(
      seq_dlt_ctx, 2
  ));

  a_dout_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_accept |=> !phy_cmd_valid ##1 !dout_presented);

  a_dout_start_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_dlt_dout_start |-> dout_presented && phy_cmd_ready && !sweep_unit_stop);

  a_dout_start_every :
  assert property (@(posedge clk) disable iff (!rst_n)
    dout_presented && phy_cmd_ready && !sweep_unit_stop |-> seq_dlt_dout_start);

  a_ctx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(req_accept && (sweep_seq_req.op == SeqOpRead)) |=> $stable(
      seq_dlt_ctx
  ));

  a_hold_only_dout :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_dout_hold |-> $past(
      walk_active_q && walk_is_dout
  ));

  // ---------------------------------------------------------------------------
  // Status and pending restore
  // ---------------------------------------------------------------------------
  a_idle_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 (seq_sweep_idle == seq_sweep_req_ready) && (seq_regs_busy == !seq_sweep_idle));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sweep_idle |-> !phy_cmd_valid && !walk_active_q);

  a_pending_set :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_valid ##1 pending_valid |-> $past(
      out_fire && out_change
  ));

  a_pending_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid ##1 !pending_valid |-> $past(
      out_fire && out_restore_last
  ) || $past(
      req_accept && setup_restore_empty
  ) || $past(
      regs_seq_restore_discard
  ));

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  a_timeout_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(seq_sweep_timeout && seq_sweep_restore_timeout));

  a_timeout_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sweep_timeout || seq_sweep_restore_timeout |=>
      !seq_sweep_timeout && !seq_sweep_restore_timeout);

  a_watchdog_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_watchdog == '0 |=> !seq_sweep_timeout && !seq_sweep_restore_timeout);

  // Stalled cycles counted exactly
  // The beat strobe follows its beat by one cycle, so each cycle is judged in
  // the next one, and its expiry must give the pulse seen then.
  logic        stall_now;
  logic        clear_now;
  logic        stall_last_q;
  logic        clear_last_q;
  logic [31:0] watchdog_last_q;
  logic [31:0] stall_count_q;
  logic        expired_q;
  logic        restart_last;
  logic [31:0] stall_count_inc;
  logic        expiry_last;

  assign stall_now = (phy_cmd_valid && !phy_cmd_ready) || dlt_seq_burst_busy;
  assign clear_now = sweep_unit_stop || (phy_cmd_valid && phy_cmd_ready) ||
      (regs_seq_watchdog == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_last_q    <= 1'b0;
      clear_last_q    <= 1'b1;
      watchdog_last_q <= '0;
    end else begin
      stall_last_q    <= stall_now;
      clear_last_q    <= clear_now;
      watchdog_last_q <= regs_seq_watchdog;
    end
  end

  assign restart_last = clear_last_q || dlt_seq_beat;
  assign stall_count_inc = (stall_count_q == '1) ? stall_count_q : stall_count_q + 1'b1;
  assign expiry_last = stall_last_q && !restart_last && !expired_q &&
      (stall_count_inc >= watchdog_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
      expired_q     <= 1'b0;
    end else if (restart_last) begin
      stall_count_q <= '0;
      expired_q     <= 1'b0;
    end else if (stall_last_q) begin
      stall_count_q <= stall_count_inc;
      expired_q     <= expired_q || expiry_last;
    end
  end

  a_watchdog_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_sweep_timeout || seq_sweep_restore_timeout) == expiry_last);

endmodule

bind ryg_cmd_seq ryg_cmd_seq_chk u_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .regs_seq_table_read_valid     (regs_seq_table_read_valid),
    .seq_regs_table_read_data_valid(seq_regs_table_read_data_valid),
    .regs_seq_watchdog             (regs_seq_watchdog),
    .sweep_seq_req_valid           (sweep_seq_req_valid),
    .sweep_seq_req                 (sweep_seq_req),
    .seq_sweep_req_ready           (seq_sweep_req_ready),
    .seq_sweep_idle                (seq_sweep_idle),
    .seq_sweep_timeout             (seq_sweep_timeout),
    .seq_sweep_restore_timeout     (seq_sweep_restore_timeout),
    .sweep_unit_stop               (sweep_unit_stop),
    .phy_cmd_valid                 (phy_cmd_valid),
    .phy_cmd_ready                 (phy_cmd_ready),
    .phy_cmd_entry                 (phy_cmd_entry),
    .phy_flush                     (phy_flush),
    .dlt_seq_credit                (dlt_seq_credit),
    .seq_dlt_dout_start            (seq_dlt_dout_start),
    .seq_dlt_ctx                   (seq_dlt_ctx),
    .dlt_seq_burst_busy            (dlt_seq_burst_busy),
    .dlt_seq_beat                  (dlt_seq_beat),
    .seq_regs_busy                 (seq_regs_busy),
    .seq_regs_dout_hold            (seq_regs_dout_hold),
    .req_accept                    (req_accept),
    .walk_active_q                 (walk_active_q),
    .walk_kind                     (walk_entry.kind),
    .walk_is_dout                  (walk_is_dout),
    .out_fire                      (out_fire),
    .out_change                    (out_flags_q.change),
    .out_restore_last              (out_flags_q.restore_last),
    .setup_restore_empty           (setup_restore_empty),
    .pending_valid                 (pending_q.valid),
    .regs_seq_restore_discard      (regs_seq_restore_discard)
);
