// =============================================================================
// ryg_result_writer_chk.sv
// Protocol and ordering checks of the result writer
// =============================================================================

module ryg_result_writer_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_engine_abort,
    input logic queue_wr_job_active,

    input logic                              dlt_wr_record_valid,
    input logic                              wr_dlt_record_ready,
    input read_record_t                      dlt_wr_record,
    input logic                              dlt_wr_window_valid,
    input logic                              wr_dlt_window_ready,
    input logic                              dlt_wr_window_buffer,
    input logic         [   AxiAddrBits-1:0] dlt_wr_window_addr,
    input logic                              wr_dlt_window_done,
    input logic                              wr_dlt_window_read_valid,
    input logic                              wr_dlt_window_read_buffer,
    input logic         [WindowAddrBits-1:0] wr_dlt_window_read_addr,

    input logic         sweep_wr_page_valid,
    input logic         wr_sweep_page_ready,
    input page_record_t sweep_wr_page,
    input logic         sweep_wr_job_valid,
    input logic         wr_sweep_job_ready,
    input job_end_t     sweep_wr_job,

    input llr_result_t llr_wr_result,

    input logic                   wr_hist_read_valid,
    input logic                   hist_wr_read_ready,
    input logic [BinAddrBits-1:0] wr_hist_read_bin,
    input logic                   hist_wr_read_data_valid,
    input logic                   wr_hist_release,

    input logic  wr_queue_cmpl_valid,
    input cmpl_t wr_queue_cmpl,

    input logic [  AxiIdBits-1:0] axi_awid,
    input logic [AxiAddrBits-1:0] axi_awaddr,
    input logic [ AxiLenBits-1:0] axi_awlen,
    input logic [            2:0] axi_awsize,
    input logic [            1:0] axi_awburst,
    input logic [            3:0] axi_awcache,
    input logic [            2:0] axi_awprot,
    input logic                   axi_awvalid,
    input logic                   axi_awready,
    input logic [AxiDataBits-1:0] axi_wdata,
    input logic [            7:0] axi_wstrb,
    input logic                   axi_wlast,
    input logic                   axi_wvalid,
    input logic                   axi_wready,
    input logic                   axi_bvalid,
    input logic                   axi_bready,

    input logic wr_regs_busy,

    // Internal state
    input logic       wr_stop,
    input logic       hist_buffer_ready,
    input logic       window_capture,
    input logic       window_slot_free,
    input logic [5:0] buffer_beats,
    input logic [7:0] buffer_credit
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int unsigned OutstandingMax = 8;
  localparam int unsigned HistOutstandingMax = 4;
  localparam int unsigned LenQueueDepth = 16;
  localparam int unsigned LenPtrBits = $clog2(LenQueueDepth);
  localparam int unsigned CountBits = 16;
  localparam int unsigned BoundaryBytes = 4096;
  localparam int unsigned BoundaryBits = $clog2(BoundaryBytes);
  localparam int unsigned WordCountBits = WindowAddrBits + 1;
  localparam logic [2:0] SizeEightBytes = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  // ---------------------------------------------------------------------------
  // Input handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_wr_record_valid && !wr_dlt_record_ready |=> dlt_wr_record_valid && $stable(
      dlt_wr_record
  ));

  a_page_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_wr_page_valid && !wr_sweep_page_ready |=> sweep_wr_page_valid && $stable(
      sweep_wr_page
  ));

  a_window_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_wr_window_valid && !wr_dlt_window_ready |=> dlt_wr_window_valid
      && $stable(
      {dlt_wr_window_buffer, dlt_wr_window_addr}
  ));

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_wr_job_valid && !wr_sweep_job_ready |=> sweep_wr_job_valid && $stable(
      sweep_wr_job
  ));

  // ---------------------------------------------------------------------------
  // Output handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid
      && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ));

  a_hist_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_hist_read_valid && !hist_wr_read_ready |=> wr_hist_read_valid && $stable(
      wr_hist_read_bin
  ));

  // ---------------------------------------------------------------------------
  // Burst shape
  // ---------------------------------------------------------------------------
  logic [BoundaryBits:0] aw_last_byte;

  assign aw_last_byte = (BoundaryBits + 1)'(axi_awaddr[BoundaryBits-1:0])
                      + (BoundaryBits + 1)'({axi_awlen, 3'b111});

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> (axi_awlen < AxiLenBits'(AxiBurstMax)) && (axi_awsize == SizeEightBytes)
      && (axi_awburst == BurstIncr) && (axi_awcache == CacheBufferable) && (axi_awprot == '0)
      && (axi_awid == '0) && (axi_awaddr[2:0] == '0));

  a_aw_no_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> (aw_last_byte < (BoundaryBits + 1)'(BoundaryBytes)));

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> (axi_wstrb == '1));

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bready);

  // ---------------------------------------------------------------------------
  // Bursts, beats and responses
  // ---------------------------------------------------------------------------
  logic                                     aw_fire;
  logic                                     w_fire;
  logic                                     b_fire;
  logic                                     aw_new;
  logic [    CountBits-1:0]                 outstanding_q;
  logic [    CountBits-1:0]                 credit_q;
  logic [    CountBits-1:0]                 credit_new;
  logic [LenQueueDepth-1:0][AxiLenBits-1:0] len_queue_q;
  logic [   LenPtrBits-1:0]                 len_write_q;
  logic [   LenPtrBits-1:0]                 len_read_q;
  logic [   AxiLenBits-1:0]                 w_beat_q;
  logic                                     aw_held_q;
  logic                                     w_last_expected;

  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire = axi_wvalid && axi_wready;
  assign b_fire = axi_bvalid && axi_bready;
  assign aw_new = axi_awvalid && !aw_held_q;
  assign credit_new = aw_new ? CountBits'(axi_awlen) + 1'b1 : '0;
  assign w_last_expected = (w_beat_q == len_queue_q[len_read_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      credit_q      <= '0;
      len_queue_q   <= '0;
      len_write_q   <= '0;
      len_read_q    <= '0;
      w_beat_q      <= '0;
      aw_held_q     <= 1'b0;
    end else begin
      aw_held_q <= axi_awvalid && !axi_awready;
      outstanding_q <= outstanding_q + CountBits'(aw_fire) - CountBits'(b_fire);
      credit_q <= credit_q + credit_new - CountBits'(w_fire);
      if (aw_new) begin
        len_queue_q[len_write_q] <= axi_awlen;
        len_write_q              <= len_write_q + 1'b1;
      end
      if (w_fire) begin
        if (w_last_expected) begin
          w_beat_q   <= '0;
          len_read_q <= len_read_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  a_outstanding_max :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= CountBits'(OutstandingMax));

  // Beats are owed from the cycle their AW is first offered, so a W beat may
  // come before AWREADY but never ahead of its AW
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid |-> (credit_q + credit_new != '0));

  a_wlast_place :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> (axi_wlast == w_last_expected));

  // The writer's credit holds every beat owed and not yet on W, and each of
  // them is in the buffer, so an AW burst is offered whole
  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    CountBits'(buffer_credit) + CountBits'(axi_wvalid) == credit_q + credit_new);

  a_aw_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> 9'(buffer_beats) >= 9'(buffer_credit));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> (outstanding_q != '0));

  a_busy_with_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid || axi_wvalid || (outstanding_q != '0) |=> wr_regs_busy);

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  a_no_burst_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> !$past(wr_stop));

  // ---------------------------------------------------------------------------
  // Job ends and completions
  // ---------------------------------------------------------------------------
  logic                 job_held_q;
  logic [JobIdBits-1:0] job_held_id_q;
  logic                 stopped_q;
  logic                 released_q;
  logic                 quiet_q;
  logic                 input_taken;

  assign input_taken = (dlt_wr_record_valid && wr_dlt_record_ready)
                     || (sweep_wr_page_valid && wr_sweep_page_ready)
                     || (dlt_wr_window_valid && wr_dlt_window_ready)
                     || (sweep_wr_job_valid && wr_sweep_job_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_held_q    <= 1'b0;
      job_held_id_q <= '0;
      stopped_q     <= 1'b0;
      released_q    <= 1'b0;
      quiet_q       <= 1'b1;
    end else begin
      if (sweep_wr_job_valid && wr_sweep_job_ready) begin
        job_held_id_q <= sweep_wr_job.job_id;
      end

      if (input_taken) begin
        quiet_q <= 1'b0;
      end else if (wr_queue_cmpl_valid) begin
        quiet_q <= 1'b1;
      end

      if (wr_queue_cmpl_valid) begin
        job_held_q <= 1'b0;
      end else if (sweep_wr_job_valid && wr_sweep_job_ready) begin
        job_held_q <= 1'b1;
      end

      if (wr_queue_cmpl_valid) begin
        stopped_q <= 1'b0;
      end else if (wr_stop) begin
        stopped_q <= 1'b1;
      end

      if (wr_queue_cmpl_valid) begin
        released_q <= 1'b0;
      end else if (wr_hist_release) begin
        released_q <= 1'b1;
      end
    end
  end

  a_job_ready_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) !job_held_q |-> wr_sweep_job_ready);

  a_cmpl_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid |-> job_held_q && queue_wr_job_active);

  a_cmpl_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid |-> wr_queue_cmpl.job_id == job_held_id_q);

  // After a completion no burst starts until the writer takes a new input, so
  // every burst of a job is issued and answered before its completion
  a_quiet_after_cmpl :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q |-> !axi_awvalid);

  a_cmpl_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid |=> !wr_queue_cmpl_valid);

  a_cmpl_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid |-> (outstanding_q == '0) && (credit_q == '0) && !axi_awvalid
      && !axi_wvalid);

  a_cmpl_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid && stopped_q |-> (wr_queue_cmpl.status == StatusAborted));

  a_cmpl_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_queue_cmpl_valid |-> (wr_queue_cmpl.status != StatusFlushed));

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_hist_release |-> !released_q);

  // The job record reads the LLR result late, so it must hold while a job end is held
  a_llr_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_held_q && $past(
      job_held_q
  ) |-> $stable(
      llr_wr_result
  ));

  a_stop_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      wr_stop
  ) |-> queue_wr_job_active && regs_engine_abort);

  // ---------------------------------------------------------------------------
  // Histogram reads
  // ---------------------------------------------------------------------------
  logic [CountBits-1:0] hist_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_pending_q <= '0;
    end else begin
      hist_pending_q <= hist_pending_q + CountBits'(wr_hist_read_valid && hist_wr_read_ready)
                      - CountBits'(hist_wr_read_data_valid);
    end
  end

  a_hist_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_pending_q <= CountBits'(HistOutstandingMax));

  a_hist_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_wr_read_data_valid |-> (hist_pending_q != '0));

  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_hist_release |-> (hist_pending_q == '0) && !wr_hist_read_valid);

  a_hist_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_wr_read_data_valid && !wr_stop |-> hist_buffer_ready);

  // ---------------------------------------------------------------------------
  // Window dumps
  // ---------------------------------------------------------------------------
  logic [    CountBits-1:0] window_held_q;
  logic [WordCountBits-1:0] window_reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_held_q  <= '0;
      window_reads_q <= '0;
    end else begin
      window_held_q <= window_held_q + CountBits'(dlt_wr_window_valid && wr_dlt_window_ready)
                     - CountBits'(wr_dlt_window_done);
      if (wr_dlt_window_done) begin
        window_reads_q <= '0;
      end else if (wr_dlt_window_read_valid) begin
        window_reads_q <= window_reads_q + 1'b1;
      end
    end
  end

  a_window_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_dlt_window_done |-> (window_held_q != '0));

  a_window_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_dlt_window_read_valid |-> (window_held_q != '0)
      && (window_reads_q < WordCountBits'(WindowBeats)));

  a_window_done_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) wr_dlt_window_done |=> !wr_dlt_window_done);

  a_window_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) window_capture |-> window_slot_free);

  logic unused_inputs;
  assign unused_inputs = ^{
    wr_dlt_window_read_buffer, wr_dlt_window_read_addr, axi_wdata, wr_queue_cmpl
  };

endmodule

bind ryg_result_writer ryg_result_writer_chk u_chk (
    .*,
    .hist_buffer_ready(u_job.hist_fifo_ready),
    .window_capture   (u_window.fetch_valid_s2_q),
    .window_slot_free (!u_window.slot_full_q[u_window.slot_write_q]),
    .buffer_beats     (u_axi.beat_count),
    .buffer_credit    (u_axi.w_credit_q)
);
