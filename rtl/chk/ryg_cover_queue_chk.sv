// =============================================================================
// ryg_cover_queue_chk.sv
// Cover points of the job and completion queues
// =============================================================================

module ryg_cover_queue_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the structs they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,

    input logic        regs_queue_push,
    input logic        regs_queue_pop,
    input logic        queue_regs_cmpl_valid,
    input cmpl_t       queue_regs_cmpl,
    input logic        job_active_q,
    input logic        regs_queue_resume,
    input logic        regs_engine_abort,
    input logic        sweep_queue_job_ready,
    input logic        sweep_queue_halt,
    input logic        wr_queue_cmpl_valid,
    input logic        offer_q,
    input logic        halted_q,
    input logic        full_q,
    input logic  [4:0] flush_count_q,
    input logic  [3:0] desc_count,
    input logic        cmpl_push,
    input logic        cmpl_pop
    // verilator lint_on UNUSEDSIGNAL
);

  logic cmpl_read;

  assign cmpl_read = regs_queue_pop && queue_regs_cmpl_valid;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  c_status_ok :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusOk));
  c_status_invalid :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusInvalid));
  c_status_aborted :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusAborted));
  c_status_flushed :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusFlushed));
  c_status_phy_timeout :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusPhyTimeout));
  c_status_phy_length :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusPhyLength));
  c_status_axi_write_error :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusAxiWriteError));
  c_status_axi_read_error :
  cover property (@(posedge clk) cmpl_read && (queue_regs_cmpl.status == StatusAxiReadError));
  c_cmpl_set1 :
  cover property (@(posedge clk) cmpl_read && queue_regs_cmpl.set_used && queue_regs_cmpl.set_index);
  c_cmpl_held :
  cover property (@(posedge clk) cmpl_read && queue_regs_cmpl.held);
  c_cmpl_saturated :
  cover property (@(posedge clk) cmpl_read && queue_regs_cmpl.saturated);

  // ---------------------------------------------------------------------------
  // Abort, halt and requests that meet
  // ---------------------------------------------------------------------------
  c_abort_idle :
  cover property (@(posedge clk) regs_engine_abort && !job_active_q && (desc_count == '0));
  c_abort_queued :
  cover property (@(posedge clk) regs_engine_abort && (desc_count != '0));
  c_push_while_halted :
  cover property (@(posedge clk) regs_queue_push && halted_q);
  c_resume_halted :
  cover property (@(posedge clk) regs_queue_resume && halted_q);
  c_queue_pop_meets_post :
  cover property (@(posedge clk) cmpl_pop && cmpl_push);
  c_queue_abort_meets_cmpl :
  cover property (@(posedge clk) regs_engine_abort && wr_queue_cmpl_valid);
  c_queue_abort_meets_take :
  cover property (@(posedge clk) regs_engine_abort && offer_q && sweep_queue_job_ready);
  c_queue_abort_halted :
  cover property (@(posedge clk) regs_engine_abort && halted_q);
  c_queue_push_flush_pending :
  cover property (@(posedge clk) regs_queue_push && (flush_count_q != '0));
  c_queue_resume_meets_halt :
  cover property (@(posedge clk) regs_queue_resume && sweep_queue_halt);
  c_queue_full_by_slots :
  cover property (@(posedge clk) full_q && (desc_count < 4'(DescFifoDepth)));

endmodule

bind ryg_job_queue ryg_cover_queue_chk u_cover_chk (.*);
