// =============================================================================
// ryg_hist_ram_formal.sv
// Histogram set ownership proof wrapper
// =============================================================================

module ryg_hist_ram_formal
  import ryg_pkg::*;
#(
    // Cycles a running clear may wait between two bin writes
    parameter int unsigned ClearStepMax = 8,
    // Cycles a clear may wait for the update path of an earlier job
    parameter int unsigned UpdateWaitMax = 6,
    localparam int unsigned StepBits = 4,
    localparam int unsigned BinIndexBits = $clog2(BinCount)
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic                              stop,
    input logic                              abort,
    input logic                              acquire_request,
    input logic                              hold,
    input logic                              drain_request,
    input logic                              release_request,
    input logic            [   SetCount-1:0] regs_release,
    input logic                              update_request,
    input logic            [BinAddrBits-1:0] update_bin,
    input logic                              llr_request,
    input logic            [BinAddrBits-1:0] llr_bin,
    input logic                              wr_request,
    input logic            [BinAddrBits-1:0] wr_bin,
    input logic                              regs_request,
    input hist_host_addr_t                   regs_addr,

    // Observed for the testbench
    output set_state_e [SetCount-1:0] set_state,
    output logic                      set_owned,
    output logic                      set_ready,
    output logic                      acquire_seen,
    output logic                      held_release_seen
);

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------
  // The sweep controller acquires once per job, only while it owns no set and
  // no acquire of its own is waiting. Drains are sent with the update path
  // idle. Every read requester holds its request until it is taken, and the
  // stream requesters may withdraw on a stop.
  logic                              sweep_hist_acquire;
  logic                              sweep_hist_drain;
  logic                              hist_sweep_set_index;
  logic                              hist_sweep_update_idle;
  logic                              dlt_hist_update_valid;
  logic                              hist_dlt_update_ready;
  hist_update_t                      dlt_hist_update;
  logic                              llr_hist_read_valid;
  logic                              hist_llr_read_ready;
  logic            [BinAddrBits-1:0] llr_hist_read_bin;
  logic                              wr_hist_read_valid;
  logic                              hist_wr_read_ready;
  logic            [BinAddrBits-1:0] wr_hist_read_bin;
  logic                              regs_hist_read_valid;
  logic                              hist_regs_read_ready;
  hist_host_addr_t                   regs_hist_read_addr;
  logic                              pending_q;

  function automatic logic [BinAddrBits-1:0] legal_bin(logic [BinAddrBits-1:0] bin);
    return bin[BinAddrBits-1] ? BinAddrBits'(AboveBin) : bin;
  endfunction

  assign sweep_hist_acquire = acquire_request && !set_owned && !pending_q;
  assign sweep_hist_drain   = drain_request && hist_sweep_update_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= (sweep_hist_acquire || pending_q) && !stop && !set_owned;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlt_hist_update_valid <= 1'b0;
      dlt_hist_update       <= '0;
      llr_hist_read_valid   <= 1'b0;
      llr_hist_read_bin     <= '0;
      wr_hist_read_valid    <= 1'b0;
      wr_hist_read_bin      <= '0;
      regs_hist_read_valid  <= 1'b0;
      regs_hist_read_addr   <= '0;
    end else begin
      if (!dlt_hist_update_valid || hist_dlt_update_ready) begin
        dlt_hist_update_valid <= update_request;
        dlt_hist_update.bin   <= legal_bin(update_bin);
        dlt_hist_update.add_a <= CellCountBits'(update_bin);
        dlt_hist_update.add_b <= CellCountBits'(update_bin);
      end
      if (!llr_hist_read_valid || hist_llr_read_ready || stop) begin
        llr_hist_read_valid <= llr_request;
        llr_hist_read_bin   <= legal_bin(llr_bin);
      end
      if (!wr_hist_read_valid || hist_wr_read_ready || stop) begin
        wr_hist_read_valid <= wr_request;
        wr_hist_read_bin   <= legal_bin(wr_bin);
      end
      if (!regs_hist_read_valid || hist_regs_read_ready) begin
        regs_hist_read_valid    <= regs_request;
        regs_hist_read_addr     <= regs_addr;
        regs_hist_read_addr.bin <= legal_bin(regs_addr.bin);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  // Bin data are left out of the proof: the bank read data are cut in the
  // proof script, and no data output is observed.
  // verilator lint_off UNUSEDSIGNAL
  logic                    hist_sweep_saturated;
  logic                    hist_llr_read_data_valid;
  bin_pair_t               hist_llr_read_data;
  logic                    hist_wr_read_data_valid;
  bin_pair_t               hist_wr_read_data;
  logic                    hist_regs_read_data_valid;
  logic      [BinBits-1:0] hist_regs_read_data;
  logic                    hist_regs_saturated;
  logic                    hist_regs_busy;
  // verilator lint_on UNUSEDSIGNAL

  ryg_hist_ram u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sweep_unit_stop          (stop),
      .regs_engine_abort        (abort),
      .sweep_hist_acquire       (sweep_hist_acquire),
      .sweep_hist_hold          (hold),
      .hist_sweep_set_ready     (set_ready),
      .hist_sweep_set_index     (hist_sweep_set_index),
      .hist_sweep_set_owned     (set_owned),
      .sweep_hist_drain         (sweep_hist_drain),
      .hist_sweep_update_idle   (hist_sweep_update_idle),
      .hist_sweep_saturated     (hist_sweep_saturated),
      .dlt_hist_update_valid    (dlt_hist_update_valid),
      .hist_dlt_update_ready    (hist_dlt_update_ready),
      .dlt_hist_update          (dlt_hist_update),
      .hist_dlt_set_ready       (),
      .llr_hist_read_valid      (llr_hist_read_valid),
      .hist_llr_read_ready      (hist_llr_read_ready),
      .llr_hist_read_bin        (llr_hist_read_bin),
      .hist_llr_read_data_valid (hist_llr_read_data_valid),
      .hist_llr_read_data       (hist_llr_read_data),
      .wr_hist_read_valid       (wr_hist_read_valid),
      .hist_wr_read_ready       (hist_wr_read_ready),
      .wr_hist_read_bin         (wr_hist_read_bin),
      .hist_wr_read_data_valid  (hist_wr_read_data_valid),
      .hist_wr_read_data        (hist_wr_read_data),
      .wr_hist_release          (release_request),
      .regs_hist_read_valid     (regs_hist_read_valid),
      .regs_hist_read_addr      (regs_hist_read_addr),
      .hist_regs_read_ready     (hist_regs_read_ready),
      .hist_regs_read_data_valid(hist_regs_read_data_valid),
      .hist_regs_read_data      (hist_regs_read_data),
      .regs_hist_release        (regs_release),
      .hist_regs_set_state      (set_state),
      .hist_regs_saturated      (hist_regs_saturated),
      .hist_regs_busy           (hist_regs_busy)
  );

  // ---------------------------------------------------------------------------
  // Internal state used by the properties and the inductive lemmas
  // ---------------------------------------------------------------------------
  logic                    acquire_take;
  logic                    acquire_set;
  logic                    acquire_wait_q;
  logic                    recent_set_q;
  logic                    clear_active_q;
  logic                    clear_active_d;
  logic                    clear_issue;
  logic                    cleared_q;
  logic [BinIndexBits-1:0] clear_addr_q;
  logic                    dut_hold_q;
  logic                    set_owned_q;
  logic                    set_ready_q;
  logic                    update_wait_q;
  logic                    rmw_busy;
  logic                    update_ready_q;
  logic                    apb_pending_q;
  logic                    apb_ready_q;

  assign acquire_take   = u_dut.acquire_take;
  assign acquire_set    = u_dut.acquire_set;
  assign acquire_wait_q = u_dut.acquire_wait_q;
  assign recent_set_q   = u_dut.recent_set_q;
  assign clear_active_q = u_dut.clear_active_q;
  assign clear_active_d = u_dut.clear_active_d;
  assign clear_issue    = u_dut.clear_issue;
  assign cleared_q      = u_dut.cleared_q;
  assign clear_addr_q   = u_dut.clear_addr_q;
  assign dut_hold_q     = u_dut.hold_q;
  assign set_owned_q    = u_dut.set_owned_q;
  assign set_ready_q    = u_dut.set_ready_q;
  assign update_wait_q  = u_dut.update_wait_q;
  assign rmw_busy       = u_dut.rmw_busy;
  assign update_ready_q = u_dut.update_ready_q;
  assign apb_pending_q  = u_dut.apb_pending_q;
  assign apb_ready_q    = u_dut.apb_ready_q;

  // ---------------------------------------------------------------------------
  // Job model
  // ---------------------------------------------------------------------------
  // The hold flag of the job and the set filled last, as the specification
  // orders acquires (set 0 first after reset), and the abort of the last cycle
  logic                hold_q;
  logic                abort_past_q;
  logic                last_filled_q;
  logic [SetCount-1:0] owned_state;
  logic [SetCount-1:0] free_state;
  logic [SetCount-1:0] filled_now;
  logic                waiting;

  for (genvar set = 0; set < SetCount; set++) begin : g_state
    assign owned_state[set] = (set_state[set] == SetFill) || (set_state[set] == SetDrain);
    assign free_state[set]  = (set_state[set] == SetFree);
  end

  assign waiting = sweep_hist_acquire || (pending_q && !set_owned);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q        <= 1'b0;
      last_filled_q <= 1'b1;
      abort_past_q  <= 1'b0;
    end else begin
      abort_past_q <= abort;
      if (sweep_hist_acquire) begin
        hold_q <= hold;
      end
      if (acquire_take) begin
        last_filled_q <= acquire_set;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  // Conditions of each set whose outcome is checked one cycle later
  logic [SetCount-1:0] no_fill_entry;
  logic [SetCount-1:0] no_drain_entry;
  logic [SetCount-1:0] owned_keep;
  logic [SetCount-1:0] owned_leave;
  logic [SetCount-1:0] no_held_entry;
  logic [SetCount-1:0] held_keep;
  logic [SetCount-1:0] held_leave;
  logic                past_valid_q;
  logic [SetCount-1:0] past_no_fill_entry_q;
  logic [SetCount-1:0] past_no_drain_entry_q;
  logic [SetCount-1:0] past_owned_keep_q;
  logic [SetCount-1:0] past_owned_leave_q;
  logic [SetCount-1:0] past_no_held_entry_q;
  logic [SetCount-1:0] past_held_keep_q;
  logic [SetCount-1:0] past_held_leave_q;
  logic [SetCount-1:0] past_free_q;
  logic                past_waiting_free_q;
  logic                past_hold_q;
  logic                past_abort_clear_q;
  logic                past_abort_late_q;

  for (genvar set = 0; set < SetCount; set++) begin : g_past
    localparam logic SetIndex = 1'(unsigned'(set));
    assign no_fill_entry[set] = (set_state[set] != SetFill) &&
        !(acquire_take && (acquire_set == SetIndex));
    assign no_drain_entry[set] = (set_state[set] != SetDrain) &&
        !((set_state[set] == SetFill) && sweep_hist_drain && (recent_set_q == SetIndex));
    assign owned_keep[set] = owned_state[set] && !release_request;
    assign owned_leave[set] = owned_state[set] && release_request;
    assign no_held_entry[set] = (set_state[set] != SetHeld) &&
        !(owned_state[set] && release_request && hold_q);
    assign held_keep[set] = (set_state[set] == SetHeld) && !regs_release[set];
    assign held_leave[set] = (set_state[set] == SetHeld) && regs_release[set];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q          <= 1'b0;
      past_no_fill_entry_q  <= '0;
      past_no_drain_entry_q <= '0;
      past_owned_keep_q     <= '0;
      past_owned_leave_q    <= '0;
      past_no_held_entry_q  <= '0;
      past_held_keep_q      <= '0;
      past_held_leave_q     <= '0;
      past_free_q           <= '0;
      past_waiting_free_q   <= 1'b0;
      past_hold_q           <= 1'b0;
      past_abort_clear_q    <= 1'b0;
      past_abort_late_q     <= 1'b0;
    end else begin
      past_valid_q          <= 1'b1;
      past_no_fill_entry_q  <= no_fill_entry;
      past_no_drain_entry_q <= no_drain_entry;
      past_owned_keep_q     <= owned_keep;
      past_owned_leave_q    <= owned_leave;
      past_no_held_entry_q  <= no_held_entry;
      past_held_keep_q      <= held_keep;
      past_held_leave_q     <= held_leave;
      past_free_q           <= free_state;
      past_waiting_free_q   <= waiting && !stop && (|free_state);
      past_hold_q           <= hold_q;
      past_abort_clear_q    <= abort && !acquire_take;
      past_abort_late_q     <= abort_past_q && !acquire_take;
    end
  end

  // ---------------------------------------------------------------------------
  // Clear progress
  // ---------------------------------------------------------------------------
  // A clear runs from the acquire until the set is ready, unless an abort in
  // this or the previous cycle or the job end cuts it short. A stop alone
  // does not. stall_q counts the cycles since the last bin write,
  // idle_stall_q the same cycles with the update path empty,
  // update_wait_cycles_q the cycles the clear waited for the update path and
  // writes_q the bins written.
  localparam int unsigned WriteCountBits = BinIndexBits + 1;

  logic                      update_busy;
  logic                      clearing_q;
  logic                      clearing_d;
  logic [      StepBits-1:0] stall_q;
  logic [      StepBits-1:0] idle_stall_q;
  logic [      StepBits-1:0] update_wait_cycles_q;
  logic [WriteCountBits-1:0] writes_q;

  assign update_busy = update_wait_q || rmw_busy;
  assign clearing_d  = acquire_take ||
      (clearing_q && !set_ready && !abort && !abort_past_q && !release_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q           <= 1'b0;
      stall_q              <= '0;
      idle_stall_q         <= '0;
      update_wait_cycles_q <= '0;
      writes_q             <= '0;
    end else begin
      clearing_q <= clearing_d;
      if (acquire_take || clear_issue || !clear_active_d) begin
        stall_q <= '0;
      end else if (stall_q != '1) begin
        stall_q <= stall_q + 1'b1;
      end
      if (acquire_take || clear_issue || !clear_active_d || update_busy) begin
        idle_stall_q <= '0;
      end else if (idle_stall_q != '1) begin
        idle_stall_q <= idle_stall_q + 1'b1;
      end
      if (acquire_take) begin
        update_wait_cycles_q <= '0;
        writes_q             <= '0;
      end else if (clearing_q) begin
        if (update_busy && (update_wait_cycles_q != '1)) begin
          update_wait_cycles_q <= update_wait_cycles_q + 1'b1;
        end
        if (clear_issue && (writes_q != '1)) begin
          writes_q <= writes_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach, for the testbench
  // ---------------------------------------------------------------------------
  assign acquire_seen = acquire_take;
  assign held_release_seen = |(regs_release &{set_state[1] == SetHeld, set_state[0] == SetHeld});

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Every set FREE out of reset
      p_reset_free : assert (past_valid_q || ((&free_state) && !set_owned && !set_ready));

      // Exclusive ownership
      p_one_owned : assert (!(&owned_state));
      p_owned_index : assert (set_owned == owned_state[hist_sweep_set_index]);
      p_acquire_free : assert (!acquire_take || free_state[acquire_set]);
      p_acquire_cause : assert (!acquire_take || ((sweep_hist_acquire || pending_q) && !stop));

      // Least recently filled FREE set
      p_acquire_lru : assert (!(acquire_take && (&free_state)) || (acquire_set != last_filled_q));

      // Acquire completes in the cycle after a set is FREE
      p_acquire_bound :
      assert (!(past_valid_q && past_waiting_free_q) ||
          (set_owned && (set_state[hist_sweep_set_index] == SetFill)));

      // Clear progress, bounded per bin
      p_clear_step : assert (stall_q < StepBits'(ClearStepMax));
      p_clear_step_idle : assert (idle_stall_q < StepBits'(2));
      p_clear_update_wait : assert (update_wait_cycles_q <= StepBits'(UpdateWaitMax));
      p_clear_writes : assert (!clearing_q || (writes_q <= WriteCountBits'(BinCount)));
      p_clear_complete :
      assert (!(clearing_q && set_ready) || (writes_q == WriteCountBits'(BinCount)));
      p_ready_fill : assert (!set_ready || (set_state[hist_sweep_set_index] == SetFill));

      // Only an abort or the job end ends a clear early, and the update path
      // counts as busy while it runs
      p_clear_runs : assert (!(clearing_q && !set_ready) || clear_active_q);
      p_idle_clear : assert (!hist_sweep_update_idle || !clear_active_q);
      p_abort_clear : assert (!past_abort_clear_q || !clear_active_q);
      p_abort_late_clear : assert (!past_abort_late_q || !clear_active_q);
    end
  end

  for (genvar set = 0; set < SetCount; set++) begin : g_set_properties
    always_comb begin
      if (rst_n) begin
        // FREE becomes FILL only by an acquire, FILL becomes DRAIN only by a
        // drain, and an owned set leaves only by the job end release, to the
        // state that the hold flag of the job names
        p_fill_entry : assert (!past_no_fill_entry_q[set] || (set_state[set] != SetFill));
        p_drain_entry : assert (!past_no_drain_entry_q[set] || (set_state[set] != SetDrain));
        p_owned_stay : assert (!past_owned_keep_q[set] || owned_state[set]);
        p_owned_exit :
        assert (!past_owned_leave_q[set] || (set_state[set] == (past_hold_q ? SetHeld : SetFree)));

        // HELD is entered only by the job end and left only by software
        p_held_entry : assert (!past_no_held_entry_q[set] || (set_state[set] != SetHeld));
        p_held_exit : assert (!past_held_keep_q[set] || (set_state[set] == SetHeld));
        p_held_release : assert (!past_held_leave_q[set] || (set_state[set] == SetFree));
        p_free_exit :
        assert (!past_free_q[set] || (set_state[set] == SetFree) || (set_state[set] == SetFill));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Inductive lemmas
      l_hold : assert (dut_hold_q == hold_q);
      l_last_filled : assert (recent_set_q == last_filled_q);
      l_owned_recent : assert (!(|owned_state) || owned_state[recent_set_q]);
      l_wait : assert (!acquire_wait_q || (pending_q && !(|owned_state)));
      l_pending : assert (!(pending_q && !set_owned) || acquire_wait_q);
      l_set_owned : assert (set_owned_q == owned_state[recent_set_q]);
      l_clear_fill : assert (!clear_active_q || (set_state[recent_set_q] == SetFill));
      l_cleared_fill : assert (!cleared_q || (set_state[recent_set_q] == SetFill));
      l_ready : assert (set_ready_q == (cleared_q && (set_state[recent_set_q] == SetFill)));
      l_clear_writes :
      assert (!(clearing_q && clear_active_q) || (writes_q == {1'b0, clear_addr_q}));
      l_clear_done : assert (!(clear_active_q && cleared_q));
    end
  end
`endif

endmodule
