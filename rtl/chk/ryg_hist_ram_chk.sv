// =============================================================================
// ryg_hist_ram_chk.sv
// Handshake, ownership and bank checks of the histogram RAM
// =============================================================================

module ryg_hist_ram_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sweep_unit_stop,
    input logic regs_engine_abort,
    input logic sweep_hist_acquire,
    input logic hist_sweep_set_ready,
    input logic hist_sweep_set_index,
    input logic hist_sweep_set_owned,
    input logic sweep_hist_drain,
    input logic hist_sweep_update_idle,
    input logic hist_sweep_saturated,

    input logic         dlt_hist_update_valid,
    input logic         hist_dlt_update_ready,
    input hist_update_t dlt_hist_update,
    input logic         hist_dlt_set_ready,

    input logic                   llr_hist_read_valid,
    input logic                   hist_llr_read_ready,
    input logic [BinAddrBits-1:0] llr_hist_read_bin,
    input logic                   hist_llr_read_data_valid,
    input logic                   wr_hist_read_valid,
    input logic                   hist_wr_read_ready,
    input logic [BinAddrBits-1:0] wr_hist_read_bin,
    input logic                   hist_wr_read_data_valid,

    input logic                           regs_hist_read_valid,
    input hist_host_addr_t                regs_hist_read_addr,
    input logic                           hist_regs_read_ready,
    input logic                           hist_regs_read_data_valid,
    input set_state_e      [SetCount-1:0] hist_regs_set_state,
    input logic                           hist_regs_saturated,
    input logic                           hist_regs_busy,

    input logic                acquire_wait_q,
    input logic                acquire_take,
    input logic                clear_active_q,
    input logic                cleared_q,
    input logic                update_wait_q,
    input logic                rmw_busy,
    input logic                rmw_valid_s3_q,
    input logic                rmw_saturate_s3_q,
    input logic [SetCount-1:0] saturated_q,
    input logic [SetCount-1:0] bank_update_write,
    input logic [SetCount-1:0] bank_apb_read,
    input logic [SetCount-1:0] bank_stream_read,
    input logic [SetCount-1:0] bank_update_read,
    input logic [SetCount-1:0] bank_clear_write
);

  localparam int unsigned StreamOutstandingMax = 4;
  localparam int unsigned OutstandingBits = 4;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  logic                       llr_fire;
  logic                       wr_fire;
  logic                       regs_fire;
  logic                       update_fire;
  logic [       SetCount-1:0] set_owned;
  logic [OutstandingBits-1:0] llr_outstanding_q;
  logic [OutstandingBits-1:0] wr_outstanding_q;
  logic [OutstandingBits-1:0] regs_outstanding_q;

  assign llr_fire    = llr_hist_read_valid && hist_llr_read_ready;
  assign wr_fire     = wr_hist_read_valid && hist_wr_read_ready;
  assign regs_fire   = regs_hist_read_valid && hist_regs_read_ready;
  assign update_fire = dlt_hist_update_valid && hist_dlt_update_ready;

  for (genvar set = 0; set < SetCount; set++) begin : g_owned
    assign set_owned[set] = (hist_regs_set_state[set] == SetFill) ||
        (hist_regs_set_state[set] == SetDrain);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_outstanding_q  <= '0;
      wr_outstanding_q   <= '0;
      regs_outstanding_q <= '0;
    end else begin
      llr_outstanding_q <= llr_outstanding_q + OutstandingBits'(llr_fire) -
          OutstandingBits'(hist_llr_read_data_valid);
      wr_outstanding_q <= wr_outstanding_q + OutstandingBits'(wr_fire) -
          OutstandingBits'(hist_wr_read_data_valid);
      regs_outstanding_q <= regs_outstanding_q + OutstandingBits'(regs_fire) -
          OutstandingBits'(hist_regs_read_data_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_update_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_hist_update_valid && !hist_dlt_update_ready |=>
      dlt_hist_update_valid && $stable(
      dlt_hist_update
  ));

  a_llr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_hist_read_valid && !hist_llr_read_ready && !sweep_unit_stop |=>
      llr_hist_read_valid && $stable(
      llr_hist_read_bin
  ));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_hist_read_valid && !hist_wr_read_ready && !sweep_unit_stop |=>
      wr_hist_read_valid && $stable(
      wr_hist_read_bin
  ));

  a_regs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_hist_read_valid && !hist_regs_read_ready |=>
      regs_hist_read_valid && $stable(
      regs_hist_read_addr
  ));

  // Bins in range
  a_update_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_hist_update_valid |-> dlt_hist_update.bin <= BinAddrBits'(AboveBin));

  a_llr_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_hist_read_valid |-> llr_hist_read_bin <= BinAddrBits'(AboveBin));

  a_wr_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_hist_read_valid |-> wr_hist_read_bin <= BinAddrBits'(AboveBin));

  a_regs_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_hist_read_valid |-> regs_hist_read_addr.bin <= BinAddrBits'(AboveBin));

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  a_stream_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hist_llr_read_ready && hist_wr_read_ready));

  a_stream_drain_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_llr_read_ready || hist_wr_read_ready |->
      hist_regs_set_state[hist_sweep_set_index] == SetDrain);

  a_llr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) llr_fire |-> ##2 hist_llr_read_data_valid);

  a_wr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire |-> ##2 hist_wr_read_data_valid);

  a_llr_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_llr_read_data_valid |-> llr_outstanding_q != '0);

  a_wr_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_wr_read_data_valid |-> wr_outstanding_q != '0);

  a_llr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_outstanding_q <= OutstandingBits'(StreamOutstandingMax));

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_outstanding_q <= OutstandingBits'(StreamOutstandingMax));

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  a_regs_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_fire |-> ##[4:5] hist_regs_read_data_valid);

  a_regs_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_regs_read_data_valid |-> regs_outstanding_q != '0);

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  a_one_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !(&set_owned));

  a_owned_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_sweep_set_owned == set_owned[hist_sweep_set_index]);

  a_ready_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_sweep_set_ready |-> hist_regs_set_state[hist_sweep_set_index] == SetFill);

  a_ready_alias :
  assert property (@(posedge clk) disable iff (!rst_n) hist_sweep_set_ready == hist_dlt_set_ready);

  a_acquire_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_hist_acquire |-> !hist_sweep_set_owned && !acquire_wait_q);

  a_drain_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_hist_drain |-> hist_sweep_update_idle);

  a_stop_cancels :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_unit_stop |=> !acquire_wait_q);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_regs_busy == (acquire_wait_q || clear_active_q));

  a_clear_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_active_q |-> hist_regs_set_state[hist_sweep_set_index] == SetFill);

  for (genvar set = 0; set < SetCount; set++) begin : g_set
    a_free_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      hist_regs_set_state[set] == SetFree |=>
        hist_regs_set_state[set] inside {SetFree, SetFill});

    a_held_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      hist_regs_set_state[set] == SetHeld |=>
        hist_regs_set_state[set] inside {SetHeld, SetFree});

    a_drain_next :
    assert property (@(posedge clk) disable iff (!rst_n)
      hist_regs_set_state[set] == SetDrain |=>
        hist_regs_set_state[set] inside {SetDrain, SetHeld, SetFree});

    // One port user per bank and cycle
    a_bank_single_user :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {
          bank_update_write[set],
          bank_apb_read[set],
          bank_stream_read[set],
          bank_update_read[set],
          bank_clear_write[set]
        }
    ));

    a_clear_after_updates :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_clear_write[set] |-> !update_wait_q && !rmw_busy);
  end

  // ---------------------------------------------------------------------------
  // Updates and saturation
  // ---------------------------------------------------------------------------
  a_update_to_ready_set :
  assert property (@(posedge clk) disable iff (!rst_n) update_fire |-> hist_dlt_set_ready);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_sweep_update_idle |-> !update_wait_q && !rmw_busy && !clear_active_q);

  a_saturated_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hist_regs_saturated == $past(
      rmw_valid_s3_q && rmw_saturate_s3_q
  ));

  a_saturated_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) hist_regs_saturated |-> |saturated_q);

  a_saturated_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_sweep_saturated |-> hist_sweep_set_owned && saturated_q[hist_sweep_set_index]);

  // ---------------------------------------------------------------------------
  // Stop and abort
  // ---------------------------------------------------------------------------
  // A stop cancels a waiting acquire and no clear starts again until the next
  // acquire. An abort ends the clear within two cycles, one more than usual
  // when a set is taken in the abort cycle.
  logic stop_idle_q;
  logic abort_idle_q;
  logic abort_past_q;
  logic aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_idle_q  <= 1'b0;
      abort_idle_q <= 1'b0;
      abort_past_q <= 1'b0;
      aborted_q    <= 1'b0;
    end else begin
      abort_past_q <= regs_engine_abort;
      if (sweep_unit_stop) begin
        stop_idle_q <= 1'b1;
      end else if (sweep_hist_acquire) begin
        stop_idle_q <= 1'b0;
      end
      if (sweep_hist_acquire) begin
        abort_idle_q <= 1'b0;
      end else if (abort_past_q) begin
        abort_idle_q <= 1'b1;
      end
      if (regs_engine_abort) begin
        aborted_q <= 1'b1;
      end else if (sweep_hist_acquire) begin
        aborted_q <= 1'b0;
      end
    end
  end

  a_stop_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stop_idle_q |-> !acquire_wait_q);

  a_stop_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_idle_q && !sweep_hist_acquire && !clear_active_q |=> !clear_active_q);

  a_abort_ends_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_engine_abort && !acquire_take |=> !clear_active_q);

  a_abort_ends_late_clear :
  assert property (@(posedge clk) disable iff (!rst_n) abort_past_q |=> !clear_active_q);

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n) abort_idle_q |-> !hist_regs_busy);

  // Without an abort since the acquire, the owned set is drained only once
  // its clear has finished, also after an error stop
  a_drain_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_hist_drain && hist_sweep_set_owned &&
      (hist_regs_set_state[hist_sweep_set_index] == SetFill) && !aborted_q |-> cleared_q);

endmodule

bind ryg_hist_ram ryg_hist_ram_chk u_chk (.*);
