// =============================================================================
// ryg_job_queue_chk.sv
// Ordering, reservation and handshake checks of the job queue
// =============================================================================

module ryg_job_queue_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       regs_queue_push,
    input logic       regs_queue_pop,
    input logic       regs_queue_resume,
    input logic       regs_engine_abort,
    input logic       queue_regs_full,
    input logic [3:0] queue_regs_desc_count,
    input logic [4:0] queue_regs_cmpl_count,
    input logic       queue_regs_halted,
    input logic       queue_regs_cmpl_posted,
    input logic       queue_regs_job_active,
    input logic       queue_wr_job_active,

    input logic  queue_sweep_job_valid,
    input desc_t queue_sweep_job,
    input logic  sweep_queue_job_ready,
    input logic  sweep_queue_halt,
    input logic  wr_queue_cmpl_valid,

    input logic [4:0] flush_count_q,
    input logic [4:0] reserved_q,
    input logic [4:0] id_count,
    input logic       job_take,
    input logic       flush_post,
    input logic       cmpl_push,
    input logic       desc_push_ready,
    input logic       desc_head_valid,
    input logic       id_push_ready,
    input logic       id_head_valid,
    input logic       cmpl_push_ready
);

  // ---------------------------------------------------------------------------
  // FIFO room and occupancy
  // ---------------------------------------------------------------------------
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_queue_push |-> !queue_regs_full && desc_push_ready && id_push_ready);

  a_take_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_take |-> desc_head_valid && id_head_valid);

  a_flush_has_id :
  assert property (@(posedge clk) disable iff (!rst_n) flush_post |-> id_head_valid);

  a_cmpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_push |-> cmpl_push_ready);

  // ---------------------------------------------------------------------------
  // Requests from the registers and the writer
  // ---------------------------------------------------------------------------
  a_command_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {regs_queue_push, regs_queue_pop, regs_queue_resume, regs_engine_abort}
  ));

  a_cmpl_of_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid |-> queue_regs_job_active && !flush_post);

  // ---------------------------------------------------------------------------
  // Job offer
  // ---------------------------------------------------------------------------
  a_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_sweep_job_valid && !sweep_queue_job_ready && !regs_engine_abort && !sweep_queue_halt
    |=> (queue_sweep_job_valid || regs_engine_abort) && $stable(
      queue_sweep_job
  ));

  a_offer_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_sweep_job_valid |-> !queue_regs_job_active && !queue_regs_halted
                              && (flush_count_q == '0) && (queue_regs_desc_count != '0));

  a_active_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      queue_regs_job_active
  ) |-> $past(
      job_take
  ));

  a_active_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      queue_regs_job_active
  ) |-> $past(
      wr_queue_cmpl_valid
  ));

  a_active_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_wr_job_active == queue_regs_job_active);

  // ---------------------------------------------------------------------------
  // Reservation invariants
  // ---------------------------------------------------------------------------
  a_id_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(id_count) == int'(queue_regs_desc_count) + int'(flush_count_q));

  a_reserved_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(reserved_q) == int'(queue_regs_job_active) + int'(id_count)
                        + int'(queue_regs_cmpl_count));

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reserved_q) <= int'(CmplFifoDepth));

  a_full_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_regs_full == ((int'(queue_regs_desc_count) == int'(DescFifoDepth))
                        || (int'(reserved_q) == int'(CmplFifoDepth))));

  // ---------------------------------------------------------------------------
  // Completion posting
  // ---------------------------------------------------------------------------
  a_posted_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_push |=> queue_regs_cmpl_posted);

  a_posted_cause :
  assert property (@(posedge clk) disable iff (!rst_n) queue_regs_cmpl_posted |-> $past(cmpl_push));

endmodule

bind ryg_job_queue ryg_job_queue_chk u_chk (.*);
