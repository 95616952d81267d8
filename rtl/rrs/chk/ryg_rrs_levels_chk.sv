// =============================================================================
// ryg_rrs_levels_chk.sv
// Job and level cache checks of the level unit
// =============================================================================

module ryg_rrs_levels_chk
  import ryg_pkg::LevelBits;
  import ryg_pkg::LevelEntries;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                        sched_levels_op_valid,
    input logic                        levels_sched_op_ready,
    input rrs_op_kind_e                op_kind,
    input logic         [DieCount-1:0] sched_levels_invalidate,
    input logic                        cmd_data_flush,
    input logic                        levels_cmd_job_valid,
    input logic                        cmd_levels_job_ready,
    input rrs_job_t                    levels_cmd_job,

    // Internal state
    input logic                                       job_fire,
    input logic [     DieBits-1:0]                    op_die,
    input logic [    DieCount-1:0][ LevelEntries-1:0] cache_valid_q,
    input logic [LevelEntries-1:0]                    update_entry,
    input logic [  ModeLevels-1:0][OffsetSumBits-1:0] level_min_q,
    input logic [  ModeLevels-1:0][OffsetSumBits-1:0] level_max_q
);

  localparam int unsigned WaitBits = 3;
  localparam logic [WaitBits-1:0] FirstJobLimit = WaitBits'(4);

  logic                op_fire;
  logic                op_direct;
  logic                op_open_q;
  logic                first_wait_q;
  logic [WaitBits-1:0] wait_count_q;

  assign op_fire   = sched_levels_op_valid && levels_sched_op_ready;
  assign op_direct = (op_kind == OpPoll) || (op_kind == OpDataOut);

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_open_q <= 1'b0;
    end else if (cmd_data_flush) begin
      op_open_q <= 1'b0;
    end else if (op_fire) begin
      op_open_q <= 1'b1;
    end else if (job_fire && levels_cmd_job.last) begin
      op_open_q <= 1'b0;
    end
  end

  // Cycles from the operation to its first job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wait_q <= 1'b0;
      wait_count_q <= '0;
    end else if (cmd_data_flush) begin
      first_wait_q <= 1'b0;
    end else if (op_fire) begin
      first_wait_q <= 1'b1;
      wait_count_q <= WaitBits'(1);
    end else if (levels_cmd_job_valid) begin
      first_wait_q <= 1'b0;
    end else if (first_wait_q && (wait_count_q != '1)) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    levels_cmd_job_valid && !cmd_levels_job_ready && !cmd_data_flush |=>
      cmd_data_flush || (levels_cmd_job_valid && $stable(
      levels_cmd_job
  )));

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    levels_sched_op_ready |-> !op_open_q && !cmd_data_flush);

  a_job_in_op :
  assert property (@(posedge clk) disable iff (!rst_n) levels_cmd_job_valid |-> op_open_q);

  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_data_flush |=> !levels_cmd_job_valid);

  a_first_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_wait_q && !levels_cmd_job_valid |-> wait_count_q < FirstJobLimit);

  a_direct_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_fire && op_direct |=> levels_cmd_job_valid && levels_cmd_job.last);

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_fire && !levels_cmd_job.last |=> levels_cmd_job_valid || cmd_data_flush);

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  a_kind_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    levels_cmd_job_valid |->
      (levels_cmd_job.op == OpPoll) == (levels_cmd_job.kind == JobPoll) &&
      (levels_cmd_job.op == OpDataOut) == (levels_cmd_job.kind == JobDataOut) &&
      (levels_cmd_job.kind != JobRead || levels_cmd_job.op == OpRead));

  a_direct_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    levels_cmd_job_valid && (levels_cmd_job.kind inside {JobPoll, JobDataOut, JobRead}) |->
      levels_cmd_job.last && !levels_cmd_job.skip);

  a_skip_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    levels_cmd_job_valid && levels_cmd_job.skip |->
      levels_cmd_job.last && (levels_cmd_job.op == OpRestore));

  a_read_ends_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    levels_cmd_job_valid && (levels_cmd_job.op == OpRead) && levels_cmd_job.last |->
      levels_cmd_job.kind == JobRead);

  // Read offsets stay inside every well-formed range of the mode
  for (genvar level = 0; level < ModeLevels; level++) begin : g_level
    logic signed [OffsetSumBits-1:0] offset;
    logic signed [OffsetSumBits-1:0] low;
    logic signed [OffsetSumBits-1:0] high;

    assign offset = OffsetSumBits'($signed(levels_cmd_job.offsets[level]));
    assign low    = $signed(level_min_q[level]);
    assign high   = $signed(level_max_q[level]);

    a_offset_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      levels_cmd_job_valid && (levels_cmd_job.op == OpRead) && (low <= high) |-> (offset >= low) && (offset <= high));
  end

  // ---------------------------------------------------------------------------
  // Level cache
  // ---------------------------------------------------------------------------
  for (genvar die = 0; die < DieCount; die++) begin : g_die
    a_invalidate :
    assert property (@(posedge clk) disable iff (!rst_n)
      sched_levels_invalidate[die] |=> cache_valid_q[die] == '0);

    for (genvar entry = 0; entry < LevelEntries; entry++) begin : g_entry
      a_valid_after_update :
      assert property (@(posedge clk) disable iff (!rst_n)
        !cache_valid_q[die][entry] ##1 cache_valid_q[die][entry] |-> $past(
          update_entry[entry] && (op_die == DieBits'(die)) && !sched_levels_invalidate[die]
      ));
    end
  end

  // Only a level job that is not a skip writes the cache
  a_update_from_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    update_entry != '0 |-> job_fire && (levels_cmd_job.kind == JobLevel) && !levels_cmd_job.skip);

endmodule

bind ryg_rrs_levels ryg_rrs_levels_chk u_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sched_levels_op_valid  (sched_levels_op_valid),
    .levels_sched_op_ready  (levels_sched_op_ready),
    .op_kind                (sched_levels_op.kind),
    .sched_levels_invalidate(sched_levels_invalidate),
    .cmd_data_flush         (cmd_data_flush),
    .levels_cmd_job_valid   (levels_cmd_job_valid),
    .cmd_levels_job_ready   (cmd_levels_job_ready),
    .levels_cmd_job         (levels_cmd_job),
    .job_fire               (job_fire),
    .op_die                 (op_q.die),
    .cache_valid_q          (cache_valid_q),
    .update_entry           (update_entry),
    .level_min_q            (level_min_q),
    .level_max_q            (level_max_q)
);
