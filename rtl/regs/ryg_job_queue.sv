// =============================================================================
// ryg_job_queue.sv
// Descriptor queue, completion queue and abort flush
// =============================================================================

module ryg_job_queue
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers
    input  logic        regs_queue_push,
    input  desc_t       regs_queue_desc,
    input  logic        regs_queue_pop,
    input  logic        regs_queue_resume,
    input  logic        regs_engine_abort,
    output logic        queue_regs_full,
    output logic        queue_regs_cmpl_valid,
    output cmpl_t       queue_regs_cmpl,
    output logic  [3:0] queue_regs_desc_count,
    output logic        queue_sweep_job_live,
    output logic  [4:0] queue_regs_cmpl_count,
    output logic        queue_regs_halted,
    output logic        queue_regs_cmpl_posted,
    output logic        queue_regs_job_active,
    output logic        queue_wr_job_active,

    // Sweep controller
    output logic  queue_sweep_job_valid,
    output desc_t queue_sweep_job,
    input  logic  sweep_queue_job_ready,
    input  logic  sweep_queue_halt,

    // Result writer
    input logic  wr_queue_cmpl_valid,
    input cmpl_t wr_queue_cmpl
);

  localparam int unsigned DescCountBits = $clog2(DescFifoDepth + 1);
  localparam int unsigned CmplCountBits = $clog2(CmplFifoDepth + 1);

  // ---------------------------------------------------------------------------
  // Queue state
  // ---------------------------------------------------------------------------
  logic                      job_active_q;
  logic                      job_active_d;
  logic                      halted_q;
  logic                      halted_d;
  logic                      offer_q;
  logic                      offer_d;
  logic                      full_q;
  logic                      full_d;
  logic                      posted_q;
  logic  [CmplCountBits-1:0] flush_count_q;
  logic  [CmplCountBits-1:0] flush_count_d;
  logic  [CmplCountBits-1:0] reserved_q;
  logic  [CmplCountBits-1:0] reserved_d;
  logic  [DescCountBits-1:0] desc_count_d;

  logic  [DescCountBits-1:0] desc_count;

  // Room and occupancy follow from the reservation count, so these serve
  // only the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                      desc_push_ready;
  logic                      desc_head_valid;
  logic                      id_push_ready;
  logic                      id_head_valid;
  logic                      cmpl_push_ready;
  // verilator lint_on UNUSEDSIGNAL

  logic  [    JobIdBits-1:0] id_head;
  logic  [CmplCountBits-1:0] id_count;
  logic  [CmplCountBits-1:0] cmpl_count;

  logic                      job_take;
  logic                      flush_post;
  logic                      cmpl_push;
  logic                      cmpl_pop;
  cmpl_t                     flush_cmpl;
  cmpl_t                     cmpl_entry;

  assign job_take   = offer_q && sweep_queue_job_ready && !regs_engine_abort;
  assign flush_post = (flush_count_q != '0) && !job_active_q;
  assign cmpl_push  = wr_queue_cmpl_valid || flush_post;
  assign cmpl_pop   = regs_queue_pop && queue_regs_cmpl_valid;

  // ---------------------------------------------------------------------------
  // Descriptors, cleared by an abort
  // ---------------------------------------------------------------------------
  ryg_fifo #(
      .Width($bits(desc_t)),
      .Depth(DescFifoDepth)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (regs_engine_abort),
      .push_valid(regs_queue_push),
      .push_ready(desc_push_ready),
      .push_data (regs_queue_desc),
      .pop_valid (desc_head_valid),
      .pop_ready (job_take),
      .pop_data  (queue_sweep_job),
      .count     (desc_count)
  );

  // ---------------------------------------------------------------------------
  // Job identifiers of queued and flushed descriptors
  // ---------------------------------------------------------------------------
  // The identifiers outlive the descriptors of an abort, so FLUSHED entries can
  // still be posted in queue order while new descriptors fill the queue again.
  ryg_fifo #(
      .Width(JobIdBits),
      .Depth(CmplFifoDepth)
  ) u_id_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(regs_queue_push),
      .push_ready(id_push_ready),
      .push_data (regs_queue_desc.job_id),
      .pop_valid (id_head_valid),
      .pop_ready (job_take || flush_post),
      .pop_data  (id_head),
      .count     (id_count)
  );

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  always_comb begin
    flush_cmpl        = '0;
    flush_cmpl.job_id = id_head;
    flush_cmpl.status = StatusFlushed;
  end

  assign cmpl_entry = flush_post ? flush_cmpl : wr_queue_cmpl;

  ryg_fifo #(
      .Width($bits(cmpl_t)),
      .Depth(CmplFifoDepth)
  ) u_cmpl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(cmpl_push),
      .push_ready(cmpl_push_ready),
      .push_data (cmpl_entry),
      .pop_valid (queue_regs_cmpl_valid),
      .pop_ready (regs_queue_pop),
      .pop_data  (queue_regs_cmpl),
      .count     (cmpl_count)
  );

  // ---------------------------------------------------------------------------
  // Job, halt, flush and reservation state
  // ---------------------------------------------------------------------------
  always_comb begin
    job_active_d  = job_take || (job_active_q && !wr_queue_cmpl_valid);
    halted_d      = sweep_queue_halt || (halted_q && !regs_queue_resume);
    flush_count_d = flush_count_q - CmplCountBits'(flush_post);
    desc_count_d  = desc_count + DescCountBits'(regs_queue_push) - DescCountBits'(job_take);
    if (regs_engine_abort) begin
      flush_count_d = id_count - CmplCountBits'(job_take) - CmplCountBits'(flush_post);
      desc_count_d  = '0;
    end
    reserved_d = reserved_q + CmplCountBits'(regs_queue_push) - CmplCountBits'(cmpl_pop);
    offer_d = (desc_count_d != '0) && !job_active_d && !halted_d && (flush_count_d == '0);
    full_d = (desc_count_d == DescCountBits'(DescFifoDepth))
             || (reserved_d == CmplCountBits'(CmplFifoDepth));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q  <= 1'b0;
      halted_q      <= 1'b0;
      offer_q       <= 1'b0;
      full_q        <= 1'b0;
      posted_q      <= 1'b0;
      flush_count_q <= '0;
      reserved_q    <= '0;
    end else begin
      job_active_q  <= job_active_d;
      halted_q      <= halted_d;
      offer_q       <= offer_d;
      full_q        <= full_d;
      posted_q      <= cmpl_push;
      flush_count_q <= flush_count_d;
      reserved_q    <= reserved_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign queue_sweep_job_valid  = offer_q && !regs_engine_abort;
  assign queue_regs_full        = full_q;
  assign queue_regs_desc_count  = desc_count;

  // A job is live for an abort from its push until its own completion is posted
  assign queue_sweep_job_live   = (job_active_q && !wr_queue_cmpl_valid) || (desc_count != '0);
  assign queue_regs_cmpl_count  = cmpl_count;
  assign queue_regs_halted      = halted_q;
  assign queue_regs_cmpl_posted = posted_q;
  assign queue_regs_job_active  = job_active_q;
  assign queue_wr_job_active    = job_active_q;

endmodule
