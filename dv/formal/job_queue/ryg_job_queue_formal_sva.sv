// =============================================================================
// ryg_job_queue_formal_sva.sv
// Concurrent assertions of the job queue proof
// =============================================================================

module ryg_job_queue_formal_sva
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports and model
    input logic                  regs_queue_push,
    input logic                  regs_engine_abort,
    input logic                  queue_full,
    input logic                  job_active,
    input logic  [          3:0] desc_count,
    input logic  [          4:0] cmpl_count,
    input logic                  queue_regs_cmpl_valid,
    input cmpl_t                 queue_regs_cmpl,
    input logic                  queue_regs_halted,
    input logic                  queue_regs_cmpl_posted,
    input logic                  queue_wr_job_active,
    input logic                  queue_sweep_job_valid,
    input desc_t                 queue_sweep_job,
    input logic                  wr_queue_cmpl_valid,
    input cmpl_t                 wr_queue_cmpl,
    input logic  [JobIdBits-1:0] writer_id_q,
    input logic  [          3:0] model_desc_q,
    input logic  [          4:0] model_flush_q,
    input logic  [          4:0] model_cmpl_q,
    input logic                  model_active_q,
    input logic                  model_halted_q,
    input logic                  model_posted_q,
    input logic                  model_offer,
    input logic                  model_flush_post,
    input logic                  model_post,
    input logic  [          6:0] model_reserved,
    input logic                  model_full,

    // Tracked job
    input logic  [2:0] track_q,
    input logic  [4:0] ahead_q,
    input logic        track_head,
    input logic        track_take,
    input logic        track_flush,
    input desc_t       tracked_desc_q,
    input cmpl_t       tracked_cmpl_q,
    input cmpl_t       flushed_cmpl,

    // Design state
    input logic                  cmpl_push,
    input logic                  flush_post,
    input cmpl_t                 cmpl_entry,
    input logic                  cmpl_push_ready,
    input logic                  desc_push_ready,
    input logic                  id_push_ready,
    input logic                  job_active_q,
    input logic                  halted_q,
    input logic                  offer_q,
    input logic                  full_q,
    input logic                  posted_q,
    input logic  [          4:0] flush_count_q,
    input logic  [          4:0] reserved_q,
    input logic  [          3:0] desc_fifo_count,
    input logic  [          4:0] id_fifo_count,
    input logic  [          4:0] cmpl_fifo_count,
    input logic  [          2:0] desc_read_ptr,
    input logic  [          2:0] desc_write_ptr,
    input logic  [          3:0] id_read_ptr,
    input logic  [          3:0] id_write_ptr,
    input logic  [          3:0] cmpl_read_ptr,
    input logic  [          3:0] cmpl_write_ptr,
    input desc_t                 tracked_desc_entry,
    input logic  [JobIdBits-1:0] tracked_id_entry,
    input cmpl_t                 tracked_cmpl_entry
);

  // Tracked job phases of the wrapper
  localparam logic [2:0] TrackQueued = 3'd1;
  localparam logic [2:0] TrackFlushing = 3'd2;
  localparam logic [2:0] TrackActive = 3'd3;
  localparam logic [2:0] TrackPosted = 3'd4;

  // ---------------------------------------------------------------------------
  // Job offer
  // ---------------------------------------------------------------------------
  p_offer_rule :
  assert property (@(posedge clk) disable iff (!rst_n) queue_sweep_job_valid == model_offer);

  p_offer_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_take |-> queue_sweep_job == tracked_desc_q);

  // ---------------------------------------------------------------------------
  // Completion posting
  // ---------------------------------------------------------------------------
  p_post_when :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_push == model_post);

  p_flush_when :
  assert property (@(posedge clk) disable iff (!rst_n) flush_post == model_flush_post);

  p_post_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid |-> cmpl_entry == wr_queue_cmpl);

  p_post_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) track_flush |-> cmpl_entry == flushed_cmpl);

  p_posted_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) model_post |=> queue_regs_cmpl_posted);

  p_posted_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !model_post |=> !queue_regs_cmpl_posted);

  p_head_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (track_q == TrackPosted) && track_head |->
      queue_regs_cmpl_valid && (queue_regs_cmpl == tracked_cmpl_q));

  // ---------------------------------------------------------------------------
  // Room and counts
  // ---------------------------------------------------------------------------
  p_cmpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_push |-> cmpl_push_ready);

  p_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_queue_push |-> desc_push_ready && id_push_ready);

  p_cmpl_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_count == model_cmpl_q);

  p_cmpl_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_regs_cmpl_valid == (model_cmpl_q != '0));

  p_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_reserved <= 7'(CmplFifoDepth));

  p_full_rule :
  assert property (@(posedge clk) disable iff (!rst_n) queue_full == model_full);

  p_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count == model_desc_q);

  p_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    (job_active == model_active_q) && (queue_wr_job_active == model_active_q));

  p_halted :
  assert property (@(posedge clk) disable iff (!rst_n) queue_regs_halted == model_halted_q);

  // ---------------------------------------------------------------------------
  // Inductive lemmas, model
  // ---------------------------------------------------------------------------
  l_desc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) model_desc_q <= 4'(DescFifoDepth));

  l_track_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackQueued |->
      (ahead_q >= model_flush_q) && (ahead_q < model_flush_q + 5'(model_desc_q)));

  l_track_flushing :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackFlushing |-> ahead_q < model_flush_q);

  l_track_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackActive |-> model_active_q && (writer_id_q == tracked_desc_q.job_id));

  l_track_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackPosted |-> ahead_q < model_cmpl_q);

  l_track_state :
  assert property (@(posedge clk) disable iff (!rst_n) track_q <= TrackPosted);

  // ---------------------------------------------------------------------------
  // Inductive lemmas, design state
  // ---------------------------------------------------------------------------
  l_job_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_active_q == model_active_q);

  l_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halted_q == model_halted_q);

  l_flush_count :
  assert property (@(posedge clk) disable iff (!rst_n) flush_count_q == model_flush_q);

  l_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q == 5'(model_reserved));

  l_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_q == ((model_desc_q != '0) && !model_active_q && !model_halted_q
                && (model_flush_q == '0)));

  l_full :
  assert property (@(posedge clk) disable iff (!rst_n) full_q == model_full);

  l_posted :
  assert property (@(posedge clk) disable iff (!rst_n) posted_q == model_posted_q);

  l_desc_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    (desc_fifo_count == model_desc_q) && (desc_write_ptr == desc_read_ptr + 3'(desc_fifo_count)));

  l_id_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    (id_fifo_count == model_flush_q + 5'(model_desc_q))
    && (id_write_ptr == id_read_ptr + 4'(id_fifo_count)));

  l_cmpl_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmpl_fifo_count == model_cmpl_q) && (cmpl_write_ptr == cmpl_read_ptr + 4'(cmpl_fifo_count)));

  l_tracked_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackQueued |-> tracked_desc_entry == tracked_desc_q);

  l_tracked_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    (track_q == TrackQueued) || (track_q == TrackFlushing) |->
      tracked_id_entry == tracked_desc_q.job_id);

  l_tracked_cmpl :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_q == TrackPosted |-> tracked_cmpl_entry == tracked_cmpl_q);

endmodule

bind ryg_job_queue_formal ryg_job_queue_formal_sva u_sva (.*);
