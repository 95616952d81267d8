// =============================================================================
// ryg_rrs_cmd_chk.sv
// Handshake, queue and watchdog checks of the command walker
// =============================================================================

module ryg_rrs_cmd_chk
  import ryg_pkg::*;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic       [TimerBits-1:0] watchdog,
    input logic                       levels_cmd_job_valid,
    input logic                       cmd_levels_job_ready,
    input logic                       levels_cmd_job_last,
    input logic                       sched_cmd_flush,
    input logic                       cmd_sched_op_done_valid,
    input logic                       cmd_sched_timeout_valid,
    input logic                       cmd_sched_timeout_burst,
    input logic                       phy_cmd_valid,
    input logic                       phy_cmd_ready,
    input phy_entry_t                 phy_cmd_entry,
    input logic                       phy_flush,
    input logic                       cmd_data_dout_valid,
    input logic                       data_cmd_dout_pop,
    input logic                       cmd_data_flush,

    // Internal state
    input logic       walk_active_q,
    input logic       dec_valid_s1,
    input logic       next_valid_q,
    input logic       skid_valid_q,
    input logic       out_valid_q,
    input logic       queue_push,
    input logic       queue_push_ready,
    input logic [1:0] queue_count,
    input logic       walk_missing_dout
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned OwedBits = 8;

  logic                dout_presented;
  logic                entry_fire;
  logic [OwedBits-1:0] done_owed_q;
  logic                timeout_seen_q;

  assign dout_presented = phy_cmd_valid && (phy_cmd_entry.kind == PhyDout);
  assign entry_fire = phy_cmd_valid && phy_cmd_ready;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> phy_flush && !phy_cmd_valid && !cmd_levels_job_ready && !cmd_data_dout_valid &&
               !cmd_sched_op_done_valid && !cmd_sched_timeout_valid);

  // ---------------------------------------------------------------------------
  // PHY handshake and flush
  // ---------------------------------------------------------------------------
  a_phy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_cmd_valid && !phy_cmd_ready && !sched_cmd_flush |=>
      phy_cmd_valid && $stable(
      phy_cmd_entry
  ));

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) phy_flush |-> !phy_cmd_valid);

  a_flush_follows :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cmd_flush |=> phy_flush);

  a_flush_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !sched_cmd_flush |=> !phy_flush);

  a_data_flush :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_data_flush == phy_flush);

  a_flush_no_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_cmd_flush || phy_flush |-> !cmd_levels_job_ready);

  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_flush |-> !walk_active_q && !dec_valid_s1 && !next_valid_q && !skid_valid_q &&
                  !cmd_data_dout_valid);

  a_skid_behind_out :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q);

  // ---------------------------------------------------------------------------
  // DOUT queue
  // ---------------------------------------------------------------------------
  a_dout_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    dout_presented |-> queue_count < 2'(QueueDepth));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 2'(QueueDepth));

  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_push_ready);

  a_push_on_dout :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push == (entry_fire && (phy_cmd_entry.kind == PhyDout) && !sched_cmd_flush));

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) data_cmd_dout_pop |-> cmd_data_dout_valid);

  a_head_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_data_dout_valid == (queue_count != '0));

  // ---------------------------------------------------------------------------
  // Operation done
  // ---------------------------------------------------------------------------
  // Last jobs taken and not yet reported, forgotten by a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_owed_q <= '0;
    end else if (sched_cmd_flush) begin
      done_owed_q <= '0;
    end else begin
      done_owed_q <= done_owed_q +
          OwedBits'(levels_cmd_job_valid && cmd_levels_job_ready && levels_cmd_job_last) -
          OwedBits'(cmd_sched_op_done_valid);
    end
  end

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_sched_op_done_valid |-> done_owed_q != '0);

  a_done_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) phy_flush |-> !cmd_sched_op_done_valid);

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_seen_q <= 1'b0;
    end else if (phy_flush) begin
      timeout_seen_q <= 1'b0;
    end else if (cmd_sched_timeout_valid && !$past(walk_missing_dout)) begin
      timeout_seen_q <= 1'b1;
    end
  end

  a_timeout_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_sched_timeout_valid && !$past(
      walk_missing_dout
  ) |-> !timeout_seen_q);

  a_timeout_not_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) phy_flush |-> !cmd_sched_timeout_valid);

  // A template that ends without its DOUT is reported apart from the watchdog
  a_timeout_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_sched_timeout_valid && !$past(
      walk_missing_dout
  ) |-> $past(
      watchdog
  ) != '0);

  a_timeout_stall :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_sched_timeout_valid && !$past(
      walk_missing_dout
  ) |-> $past(
      (phy_cmd_valid && !phy_cmd_ready) || cmd_data_dout_valid
  ));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == 2'(QueueDepth));

  c_timeout_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
    cmd_sched_timeout_valid && cmd_sched_timeout_burst);

  c_timeout_entry :
  cover property (@(posedge clk) disable iff (!rst_n)
    cmd_sched_timeout_valid && !cmd_sched_timeout_burst);

  c_flush_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n) sched_cmd_flush && cmd_data_dout_valid);

  c_flush_presented :
  cover property (@(posedge clk) disable iff (!rst_n) sched_cmd_flush && phy_cmd_valid);

endmodule

bind ryg_rrs_cmd ryg_rrs_cmd_chk u_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .watchdog               (regs_cfg.watchdog),
    .levels_cmd_job_valid   (levels_cmd_job_valid),
    .cmd_levels_job_ready   (cmd_levels_job_ready),
    .levels_cmd_job_last    (levels_cmd_job.last),
    .sched_cmd_flush        (sched_cmd_flush),
    .cmd_sched_op_done_valid(cmd_sched_op_done_valid),
    .cmd_sched_timeout_valid(cmd_sched_timeout_valid),
    .cmd_sched_timeout_burst(cmd_sched_timeout.burst),
    .phy_cmd_valid          (phy_cmd_valid),
    .phy_cmd_ready          (phy_cmd_ready),
    .phy_cmd_entry          (phy_cmd_entry),
    .phy_flush              (phy_flush),
    .cmd_data_dout_valid    (cmd_data_dout_valid),
    .data_cmd_dout_pop      (data_cmd_dout_pop),
    .cmd_data_flush         (cmd_data_flush),
    .walk_active_q          (walk_active_q),
    .dec_valid_s1           (dec_valid_s1),
    .next_valid_q           (next_valid_q),
    .skid_valid_q           (skid_valid_q),
    .out_valid_q            (out_valid_q),
    .queue_push             (queue_push),
    .queue_push_ready       (queue_push_ready),
    .queue_count            (queue_count),
    .walk_missing_dout      (walk_missing_dout)
);
