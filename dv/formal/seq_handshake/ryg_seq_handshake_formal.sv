// =============================================================================
// ryg_seq_handshake_formal.sv
// Sequencer PHY handshake proof wrapper
// =============================================================================

module ryg_seq_handshake_formal
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic                              table_write_valid,
    input table_write_t                      table_write,
    input logic                              table_read_valid,
    input table_write_t                      table_read,
    input logic         [              31:0] watchdog,
    input logic                              request_new,
    input seq_req_t                          request_value,
    input logic         [LevelEntryBits-1:0] level_select,
    input logic                              stop,
    input logic                              phy_ready,
    input logic                              credit_offer,
    input logic                              burst_busy,
    input logic                              beat,
    input logic                              restore_discard,

    // Observed for the testbench
    output logic       phy_valid,
    output phy_entry_t phy_entry,
    output logic       phy_flush,
    output logic       dout_start,
    output logic       dout_waited,
    output logic       withdrawn
);

  // ---------------------------------------------------------------------------
  // Sweep controller
  // ---------------------------------------------------------------------------
  // A request is held with its payload until taken. In the cycle of a stop it
  // is withdrawn and dropped.
  logic     request_valid_q;
  seq_req_t request_q;
  logic     request_ready;
  logic     request_accept;

  assign request_accept = request_valid_q && request_ready && !stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (stop || request_accept) begin
      request_valid_q <= 1'b0;
    end else if (request_new) begin
      request_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!request_valid_q || stop || request_accept) begin
      request_q <= request_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Delta engine
  // ---------------------------------------------------------------------------
  // Credit is free, except that it falls in the cycle after a DOUT transfer
  logic dout_start_q;
  logic credit;

  assign credit = credit_offer && !dout_start_q;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                table_read_data_valid;
  logic         [31:0] table_read_data;
  logic                idle;
  logic                timeout;
  logic                restore_timeout;
  level_entry_t        level_entry;
  read_ctx_t           ctx;
  logic                busy;
  logic                dout_hold;
  logic                restore_pending;

  ryg_cmd_seq u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .regs_seq_table_write_valid    (table_write_valid),
      .regs_seq_table_write          (table_write),
      .regs_seq_table_read_valid     (table_read_valid),
      .regs_seq_table_read           (table_read),
      .seq_regs_table_read_data_valid(table_read_data_valid),
      .seq_regs_table_read_data      (table_read_data),
      .regs_seq_watchdog             (watchdog),
      .sweep_seq_req_valid           (request_valid_q && !stop),
      .sweep_seq_req                 (request_q),
      .seq_sweep_req_ready           (request_ready),
      .seq_sweep_idle                (idle),
      .seq_sweep_timeout             (timeout),
      .seq_sweep_restore_timeout     (restore_timeout),
      .sweep_seq_level_select        (level_select),
      .seq_sweep_level_entry         (level_entry),
      .sweep_unit_stop               (stop),
      .phy_cmd_valid                 (phy_valid),
      .phy_cmd_ready                 (phy_ready),
      .phy_cmd_entry                 (phy_entry),
      .phy_flush                     (phy_flush),
      .dlt_seq_credit                (credit),
      .seq_dlt_dout_start            (dout_start),
      .seq_dlt_ctx                   (ctx),
      .dlt_seq_burst_busy            (burst_busy),
      .dlt_seq_beat                  (beat),
      .seq_regs_busy                 (busy),
      .seq_regs_dout_hold            (dout_hold),
      .seq_regs_restore_pending      (restore_pending),
      .regs_seq_restore_discard      (restore_discard)
  );

  // ---------------------------------------------------------------------------
  // History of the ports
  // ---------------------------------------------------------------------------
  logic       previous_valid_q;
  logic       previous_ready_q;
  logic       previous_stop_q;
  logic       previous_credit_q;
  phy_entry_t previous_entry_q;
  read_ctx_t  ctx_previous_q;
  read_ctx_t  ctx_earlier_q;
  logic       dout_presented;
  logic       dout_new;
  logic       held;

  assign dout_presented = phy_valid && (phy_entry.kind == PhyDout);
  assign held = previous_valid_q && !previous_ready_q;
  assign dout_new = dout_presented && !held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q  <= 1'b0;
      previous_ready_q  <= 1'b0;
      previous_stop_q   <= 1'b0;
      previous_credit_q <= 1'b0;
      dout_start_q      <= 1'b0;
    end else begin
      previous_valid_q  <= phy_valid;
      previous_ready_q  <= phy_ready;
      previous_stop_q   <= stop;
      previous_credit_q <= credit;
      dout_start_q      <= dout_start;
    end
  end

  always_ff @(posedge clk) begin
    previous_entry_q <= phy_entry;
    ctx_previous_q   <= ctx;
    ctx_earlier_q    <= ctx_previous_q;
  end

  // ---------------------------------------------------------------------------
  // Reach, for the testbench
  // ---------------------------------------------------------------------------
  assign dout_waited = dout_presented && !phy_ready;
  assign withdrawn   = held && !phy_valid;

  // ---------------------------------------------------------------------------
  // Internal state used by the lemmas
  // ---------------------------------------------------------------------------
  logic ready_q;
  logic idle_q;
  logic walk_active_q;
  logic out_valid_q;
  logic flush_q;
  logic out_request_last;

  assign ready_q          = u_dut.ready_q;
  assign idle_q           = u_dut.idle_q;
  assign walk_active_q    = u_dut.walk_active_q;
  assign out_valid_q      = u_dut.out_valid_q;
  assign flush_q          = u_dut.flush_q;
  assign out_request_last = u_dut.out_flags_q.request_last;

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
      // An entry stays presented, unchanged, until it transfers or a flush
      // withdraws it
      p_hold : assert (!held || phy_flush || (phy_valid && (phy_entry == previous_entry_q)));

      // A flush cycle presents nothing, and follows every stop
      p_flush_quiet : assert (!phy_flush || !phy_valid);
      p_flush_after_stop : assert (!previous_stop_q || phy_flush);
      p_flush_no_dout : assert (!phy_flush || !dout_start);

      // A DOUT is presented only with credit for the context it carries, and
      // never on the credit of the DOUT before it
      p_dout_credit : assert (!dout_new || previous_credit_q);
      p_dout_own_credit : assert (!dout_new || !dout_start_q);
      p_dout_context : assert (!dout_new || (ctx == ctx_earlier_q));
      p_dout_context_held : assert (!(dout_presented && held) || (ctx == ctx_previous_q));
      p_dout_start : assert (dout_start == (dout_presented && phy_ready && !stop));

      // Inductive lemmas
      l_ready_idle : assert (!ready_q || idle_q);
      l_idle_quiet : assert (!idle_q || (!walk_active_q && !out_valid_q));
      l_last_entry : assert (!(out_valid_q && out_request_last) || !walk_active_q);
      l_valid : assert (out_valid_q == phy_valid);
      l_flush : assert (flush_q == phy_flush);
      l_history : assert (!previous_valid_q || previous_ready_q || previous_stop_q || phy_valid);
    end
  end
`endif

endmodule
