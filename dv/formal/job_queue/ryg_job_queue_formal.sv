// =============================================================================
// ryg_job_queue_formal.sv
// Job queue proof wrapper with a tracked job
// =============================================================================

module ryg_job_queue_formal
  import ryg_pkg::*;
#(
    localparam int unsigned DescCountBits = $clog2(DescFifoDepth + 1),
    localparam int unsigned CmplCountBits = $clog2(CmplFifoDepth + 1),
    localparam int unsigned DescPtrBits   = $clog2(DescFifoDepth),
    localparam int unsigned CmplPtrBits   = $clog2(CmplFifoDepth)
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic    [ 2:0] command,
    input desc_t          push_desc,
    input logic           sweep_ready,
    input logic           sweep_halt,
    input logic           post_request,
    input status_e        post_status,
    input logic    [ 7:0] post_valley,
    input logic    [15:0] post_pages,
    input logic           track_request,

    // Observed for the testbench
    output logic       queue_full,
    output logic       job_active,
    output logic [3:0] desc_count,
    output logic [4:0] cmpl_count,
    output logic       flush_post_seen,
    output logic       aborted_post_seen,
    output logic       tracked_done
);

  // ---------------------------------------------------------------------------
  // Commands, one per cycle as the registers send them
  // ---------------------------------------------------------------------------
  localparam logic [2:0] CommandPush = 3'd1;
  localparam logic [2:0] CommandPop = 3'd2;
  localparam logic [2:0] CommandResume = 3'd3;
  localparam logic [2:0] CommandAbort = 3'd4;

  logic  regs_queue_push;
  logic  regs_queue_pop;
  logic  regs_queue_resume;
  logic  regs_engine_abort;
  logic  queue_regs_cmpl_valid;
  cmpl_t queue_regs_cmpl;
  logic  queue_regs_halted;
  logic  queue_regs_cmpl_posted;
  logic  queue_wr_job_active;
  logic  queue_sweep_job_valid;
  desc_t queue_sweep_job;
  logic  wr_queue_cmpl_valid;
  cmpl_t wr_queue_cmpl;

  assign regs_queue_push   = (command == CommandPush) && !queue_full;
  assign regs_queue_pop    = (command == CommandPop);
  assign regs_queue_resume = (command == CommandResume);
  assign regs_engine_abort = (command == CommandAbort);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  ryg_job_queue u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_queue_push       (regs_queue_push),
      .regs_queue_desc       (push_desc),
      .regs_queue_pop        (regs_queue_pop),
      .regs_queue_resume     (regs_queue_resume),
      .regs_engine_abort     (regs_engine_abort),
      .queue_regs_full       (queue_full),
      .queue_regs_cmpl_valid (queue_regs_cmpl_valid),
      .queue_regs_cmpl       (queue_regs_cmpl),
      .queue_regs_desc_count (desc_count),
      .queue_sweep_job_live  (),
      .queue_regs_cmpl_count (cmpl_count),
      .queue_regs_halted     (queue_regs_halted),
      .queue_regs_cmpl_posted(queue_regs_cmpl_posted),
      .queue_regs_job_active (job_active),
      .queue_wr_job_active   (queue_wr_job_active),
      .queue_sweep_job_valid (queue_sweep_job_valid),
      .queue_sweep_job       (queue_sweep_job),
      .sweep_queue_job_ready (sweep_ready),
      .sweep_queue_halt      (sweep_halt),
      .wr_queue_cmpl_valid   (wr_queue_cmpl_valid),
      .wr_queue_cmpl         (wr_queue_cmpl)
  );

  // ---------------------------------------------------------------------------
  // Result writer
  // ---------------------------------------------------------------------------
  // The writer posts once for the active job, with the identifier it took
  // from the offered descriptor. It reports ABORTED when an abort met the
  // job before the cycle of its completion.
  logic [JobIdBits-1:0] writer_id_q;
  logic                 writer_aborted_q;
  logic                 job_taken;

  assign job_taken = queue_sweep_job_valid && sweep_ready;
  assign wr_queue_cmpl_valid = post_request && queue_wr_job_active;

  always_comb begin
    wr_queue_cmpl            = '0;
    wr_queue_cmpl.job_id     = writer_id_q;
    wr_queue_cmpl.valley     = post_valley;
    wr_queue_cmpl.pages_done = post_pages;
    wr_queue_cmpl.status     = post_status;
    if ((post_status == StatusFlushed) || (post_status == StatusAborted)) begin
      wr_queue_cmpl.status = StatusOk;
    end
    if (writer_aborted_q) begin
      wr_queue_cmpl.status = StatusAborted;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_aborted_q <= 1'b0;
    end else if (job_taken) begin
      writer_aborted_q <= 1'b0;
    end else if (regs_engine_abort && queue_wr_job_active && !wr_queue_cmpl_valid) begin
      writer_aborted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_taken) begin
      writer_id_q <= queue_sweep_job.job_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy model of the specification
  // ---------------------------------------------------------------------------
  logic [DescCountBits-1:0] model_desc_q;
  logic [CmplCountBits-1:0] model_flush_q;
  logic [CmplCountBits-1:0] model_cmpl_q;
  logic                     model_active_q;
  logic                     model_halted_q;
  logic                     model_posted_q;
  logic                     model_offer;
  logic                     model_take;
  logic                     model_flush_post;
  logic                     model_post;
  logic                     model_pop;
  logic                     model_id_pop;
  logic [              6:0] model_reserved;
  logic                     model_full;

  assign model_offer = (model_desc_q != '0) && !model_active_q && !model_halted_q &&
      (model_flush_q == '0) && !regs_engine_abort;
  assign model_take = model_offer && sweep_ready;
  assign model_flush_post = (model_flush_q != '0) && !model_active_q;
  assign model_post = model_flush_post || wr_queue_cmpl_valid;
  assign model_pop = regs_queue_pop && (model_cmpl_q != '0);
  assign model_id_pop = model_take || model_flush_post;
  assign model_reserved = 7'(model_active_q) + 7'(model_desc_q) + 7'(model_flush_q) +
      7'(model_cmpl_q);
  assign model_full = (model_desc_q == DescCountBits'(DescFifoDepth)) ||
      (model_reserved == 7'(CmplFifoDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_desc_q   <= '0;
      model_flush_q  <= '0;
      model_cmpl_q   <= '0;
      model_active_q <= 1'b0;
      model_halted_q <= 1'b0;
      model_posted_q <= 1'b0;
    end else begin
      if (regs_engine_abort) begin
        model_desc_q <= '0;
        model_flush_q <= model_flush_q + CmplCountBits'(model_desc_q) -
            CmplCountBits'(model_flush_post);
      end else begin
        model_desc_q <= model_desc_q + DescCountBits'(regs_queue_push) - DescCountBits'(model_take);
        model_flush_q <= model_flush_q - CmplCountBits'(model_flush_post);
      end
      model_cmpl_q   <= model_cmpl_q + CmplCountBits'(model_post) - CmplCountBits'(model_pop);
      model_active_q <= model_take || (model_active_q && !wr_queue_cmpl_valid);
      model_halted_q <= sweep_halt || (model_halted_q && !regs_queue_resume);
      model_posted_q <= model_post;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked job
  // ---------------------------------------------------------------------------
  // One pushed job, chosen freely by track_request, is followed with the
  // number of entries ahead of it: in the descriptor and identifier queues
  // until it is taken or flushed, then in the completion queue until it is
  // popped. It must come out of each queue exactly when that number has
  // drained, with its own contents.
  // Plain codes rather than an enum, so the bound checker takes them as bits
  localparam logic [2:0] TrackIdle = 3'd0;
  localparam logic [2:0] TrackQueued = 3'd1;
  localparam logic [2:0] TrackFlushing = 3'd2;
  localparam logic [2:0] TrackActive = 3'd3;
  localparam logic [2:0] TrackPosted = 3'd4;

  logic  [              2:0] track_q;
  logic  [              2:0] track_d;
  logic  [CmplCountBits-1:0] ahead_q;
  logic  [CmplCountBits-1:0] ahead_d;
  desc_t                     tracked_desc_q;
  cmpl_t                     tracked_cmpl_q;
  cmpl_t                     tracked_cmpl_d;
  cmpl_t                     flushed_cmpl;
  logic                      track_head;
  logic                      track_start;
  logic                      track_take;
  logic                      track_flush;
  logic                      track_writer_post;

  always_comb begin
    flushed_cmpl        = '0;
    flushed_cmpl.job_id = tracked_desc_q.job_id;
    flushed_cmpl.status = StatusFlushed;
  end

  assign track_head = (ahead_q == '0);
  assign track_start = track_request && regs_queue_push && (track_q == TrackIdle);
  assign track_take = (track_q == TrackQueued) && track_head && model_take;
  assign track_flush = (track_q == TrackFlushing) && track_head && model_flush_post;
  assign track_writer_post = (track_q == TrackActive) && wr_queue_cmpl_valid;
  assign tracked_done = (track_q == TrackPosted) && track_head && model_pop;

  always_comb begin
    track_d        = track_q;
    ahead_d        = ahead_q;
    tracked_cmpl_d = tracked_cmpl_q;
    case (track_q)
      TrackIdle: begin
        if (track_start) begin
          track_d = TrackQueued;
          ahead_d = model_flush_q + CmplCountBits'(model_desc_q) - CmplCountBits'(model_id_pop);
        end
      end
      TrackQueued: begin
        if (track_take) begin
          track_d = TrackActive;
        end else begin
          if (regs_engine_abort) begin
            track_d = TrackFlushing;
          end
          ahead_d = ahead_q - CmplCountBits'(model_id_pop);
        end
      end
      TrackFlushing: begin
        if (track_flush) begin
          track_d        = TrackPosted;
          ahead_d        = model_cmpl_q - CmplCountBits'(model_pop);
          tracked_cmpl_d = flushed_cmpl;
        end else begin
          ahead_d = ahead_q - CmplCountBits'(model_id_pop);
        end
      end
      TrackActive: begin
        if (track_writer_post) begin
          track_d        = TrackPosted;
          ahead_d        = model_cmpl_q - CmplCountBits'(model_pop);
          tracked_cmpl_d = wr_queue_cmpl;
        end
      end
      TrackPosted: begin
        if (tracked_done) begin
          track_d = TrackIdle;
        end else begin
          ahead_d = ahead_q - CmplCountBits'(model_pop);
        end
      end
      default: track_d = TrackIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= TrackIdle;
      ahead_q <= '0;
    end else begin
      track_q <= track_d;
      ahead_q <= ahead_d;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_desc_q <= push_desc;
    end
    tracked_cmpl_q <= tracked_cmpl_d;
  end

  // ---------------------------------------------------------------------------
  // Reach, for the testbench
  // ---------------------------------------------------------------------------
  assign flush_post_seen   = model_flush_post;
  assign aborted_post_seen = wr_queue_cmpl_valid && (wr_queue_cmpl.status == StatusAborted);

  // ---------------------------------------------------------------------------
  // Internal state used by the properties and the inductive lemmas
  // ---------------------------------------------------------------------------
  logic                      cmpl_push;
  logic                      flush_post;
  cmpl_t                     cmpl_entry;
  logic                      cmpl_push_ready;
  logic                      desc_push_ready;
  logic                      id_push_ready;
  logic                      job_active_q;
  logic                      halted_q;
  logic                      offer_q;
  logic                      full_q;
  logic                      posted_q;
  logic  [CmplCountBits-1:0] flush_count_q;
  logic  [CmplCountBits-1:0] reserved_q;
  logic  [DescCountBits-1:0] desc_fifo_count;
  logic  [CmplCountBits-1:0] id_fifo_count;
  logic  [CmplCountBits-1:0] cmpl_fifo_count;
  logic  [  DescPtrBits-1:0] desc_read_ptr;
  logic  [  DescPtrBits-1:0] desc_write_ptr;
  logic  [  CmplPtrBits-1:0] id_read_ptr;
  logic  [  CmplPtrBits-1:0] id_write_ptr;
  logic  [  CmplPtrBits-1:0] cmpl_read_ptr;
  logic  [  CmplPtrBits-1:0] cmpl_write_ptr;
  logic  [  DescPtrBits-1:0] tracked_desc_slot;
  logic  [  CmplPtrBits-1:0] tracked_id_slot;
  logic  [  CmplPtrBits-1:0] tracked_cmpl_slot;
  desc_t                     tracked_desc_entry;
  logic  [    JobIdBits-1:0] tracked_id_entry;
  cmpl_t                     tracked_cmpl_entry;

  assign cmpl_push          = u_dut.cmpl_push;
  assign flush_post         = u_dut.flush_post;
  assign cmpl_entry         = u_dut.cmpl_entry;
  assign cmpl_push_ready    = u_dut.cmpl_push_ready;
  assign desc_push_ready    = u_dut.desc_push_ready;
  assign id_push_ready      = u_dut.id_push_ready;
  assign job_active_q       = u_dut.job_active_q;
  assign halted_q           = u_dut.halted_q;
  assign offer_q            = u_dut.offer_q;
  assign full_q             = u_dut.full_q;
  assign posted_q           = u_dut.posted_q;
  assign flush_count_q      = u_dut.flush_count_q;
  assign reserved_q         = u_dut.reserved_q;
  assign desc_fifo_count    = u_dut.u_desc_fifo.count_q;
  assign id_fifo_count      = u_dut.u_id_fifo.count_q;
  assign cmpl_fifo_count    = u_dut.u_cmpl_fifo.count_q;
  assign desc_read_ptr      = u_dut.u_desc_fifo.read_ptr_q;
  assign desc_write_ptr     = u_dut.u_desc_fifo.write_ptr_q;
  assign id_read_ptr        = u_dut.u_id_fifo.read_ptr_q;
  assign id_write_ptr       = u_dut.u_id_fifo.write_ptr_q;
  assign cmpl_read_ptr      = u_dut.u_cmpl_fifo.read_ptr_q;
  assign cmpl_write_ptr     = u_dut.u_cmpl_fifo.write_ptr_q;

  // Slots of the tracked job, counted from each head. Descriptors of flushed
  // jobs are gone, so the tracked descriptor sits behind them.
  assign tracked_desc_slot  = desc_read_ptr + DescPtrBits'(ahead_q - model_flush_q);
  assign tracked_id_slot    = id_read_ptr + CmplPtrBits'(ahead_q);
  assign tracked_cmpl_slot  = cmpl_read_ptr + CmplPtrBits'(ahead_q);
  assign tracked_desc_entry = u_dut.u_desc_fifo.entry_q[tracked_desc_slot];
  assign tracked_id_entry   = u_dut.u_id_fifo.entry_q[tracked_id_slot];
  assign tracked_cmpl_entry = u_dut.u_cmpl_fifo.entry_q[tracked_cmpl_slot];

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
      // Jobs are offered exactly when the rules allow, and in queue order
      p_offer_rule : assert (queue_sweep_job_valid == model_offer);
      p_offer_tracked : assert (!(track_take) || (queue_sweep_job == tracked_desc_q));

      // Completions are posted exactly when due, and in queue order
      p_post_when : assert (cmpl_push == model_post);
      p_flush_when : assert (flush_post == model_flush_post);
      p_post_writer : assert (!wr_queue_cmpl_valid || (cmpl_entry == wr_queue_cmpl));
      p_post_flushed : assert (!track_flush || (cmpl_entry == flushed_cmpl));
      p_posted_pulse : assert (queue_regs_cmpl_posted == model_posted_q);
      p_head_tracked :
      assert (!((track_q == TrackPosted) && track_head) ||
          (queue_regs_cmpl_valid && (queue_regs_cmpl == tracked_cmpl_q)));

      // Nothing lost: every queue has room for what it is given
      p_cmpl_room : assert (!cmpl_push || cmpl_push_ready);
      p_push_room : assert (!regs_queue_push || (desc_push_ready && id_push_ready));
      p_cmpl_count : assert (cmpl_count == model_cmpl_q);
      p_cmpl_valid : assert (queue_regs_cmpl_valid == (model_cmpl_q != '0));
      p_reserved_bound : assert (model_reserved <= 7'(CmplFifoDepth));

      // Push refusal, interface specification section 5.1, and the status levels
      p_full_rule : assert (queue_full == model_full);
      p_desc_count : assert (desc_count == model_desc_q);
      p_active : assert ((job_active == model_active_q) && (queue_wr_job_active == model_active_q));
      p_halted : assert (queue_regs_halted == model_halted_q);

      // Inductive lemmas, model
      l_desc_bound : assert (model_desc_q <= DescCountBits'(DescFifoDepth));
      l_track_queued :
      assert ((track_q != TrackQueued) ||
          ((ahead_q >= model_flush_q) &&
          (ahead_q < model_flush_q + CmplCountBits'(model_desc_q))));
      l_track_flushing : assert ((track_q != TrackFlushing) || (ahead_q < model_flush_q));
      l_track_active :
      assert ((track_q != TrackActive) ||
          (model_active_q && (writer_id_q == tracked_desc_q.job_id)));
      l_track_posted : assert ((track_q != TrackPosted) || (ahead_q < model_cmpl_q));
      l_track_state : assert (track_q <= TrackPosted);

      // Inductive lemmas, design state
      l_job_active : assert (job_active_q == model_active_q);
      l_halted : assert (halted_q == model_halted_q);
      l_flush_count : assert (flush_count_q == model_flush_q);
      l_reserved : assert (reserved_q == CmplCountBits'(model_reserved));
      l_offer :
      assert (offer_q == ((model_desc_q != '0) && !model_active_q && !model_halted_q &&
          (model_flush_q == '0)));
      l_full : assert (full_q == model_full);
      l_posted : assert (posted_q == model_posted_q);
      l_desc_fifo :
      assert ((desc_fifo_count == model_desc_q) &&
          (desc_write_ptr == desc_read_ptr + DescPtrBits'(desc_fifo_count)));
      l_id_fifo :
      assert ((id_fifo_count == model_flush_q + CmplCountBits'(model_desc_q)) &&
          (id_write_ptr == id_read_ptr + CmplPtrBits'(id_fifo_count)));
      l_cmpl_fifo :
      assert ((cmpl_fifo_count == model_cmpl_q) &&
          (cmpl_write_ptr == cmpl_read_ptr + CmplPtrBits'(cmpl_fifo_count)));
      l_tracked_desc : assert ((track_q != TrackQueued) || (tracked_desc_entry == tracked_desc_q));
      l_tracked_id :
      assert (!((track_q == TrackQueued) || (track_q == TrackFlushing)) ||
          (tracked_id_entry == tracked_desc_q.job_id));
      l_tracked_cmpl : assert ((track_q != TrackPosted) || (tracked_cmpl_entry == tracked_cmpl_q));
    end
  end
`endif

endmodule
