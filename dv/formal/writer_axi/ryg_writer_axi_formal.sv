// =============================================================================
// ryg_writer_axi_formal.sv
// Result writer proof wrapper with an AXI4 burst model
// =============================================================================

module ryg_writer_axi_formal
  import ryg_pkg::*;
#(
    localparam int unsigned Sources = 3,
    localparam int unsigned BurstBeatBits = $clog2(AxiBurstMax + 1),
    localparam int unsigned LenBits = $clog2(AxiBurstMax),
    localparam int unsigned OutstandingMax = 8,
    localparam int unsigned BufferBeats = 32,
    localparam int unsigned CommandDepth = 4,
    localparam int unsigned BufferPtrBits = $clog2(BufferBeats),
    localparam int unsigned BufferCountBits = $clog2(BufferBeats + 1),
    localparam int unsigned CommandPtrBits = $clog2(CommandDepth),
    localparam int unsigned CommandCountBits = $clog2(CommandDepth + 1),
    localparam int unsigned LenQueueDepth = 8,
    localparam int unsigned LenPtrBits = $clog2(LenQueueDepth),
    localparam int unsigned CountBits = 8,
    localparam int unsigned BoundaryBits = 12
) (
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic                                         job_start,
    input logic                                         abort_request,
    input logic        [Sources-2:0]                    segment_request,
    input logic        [Sources-2:0][  AxiAddrBits-1:0] segment_addr,
    input logic        [Sources-2:0][BeatIndexBits-1:0] segment_beats,
    input logic        [Sources-2:0]                    source_beat_request,
    input logic                                         job_end_request,
    input job_end_t                                     job_end_free,
    input llr_result_t                                  llr_free,
    input logic                                         hist_ready,
    input logic                                         hist_data_request,
    input bin_pair_t                                    hist_data,
    input logic                                         awready,
    input logic                                         wready,
    input logic                                         b_request,
    input logic        [        1:0]                    bresp,
    input logic                                         track_request,

    // Observed for the testbench
    output logic job_active,
    output logic aw_seen,
    output logic w_last_seen,
    output logic cmpl_seen,
    output logic aborted_cmpl_seen,
    output logic tracked_done,
    output logic buffer_full,
    output logic w_early_seen
);

  // ---------------------------------------------------------------------------
  // Queue and sweep controller
  // ---------------------------------------------------------------------------
  // The queue holds one job active until the cycle after its completion. The
  // sweep controller sends one job end per job, held until taken, with an
  // 8-byte aligned result base and the LLR result held with it.
  logic        job_active_q;
  logic        job_end_sent_q;
  logic        job_valid_q;
  job_end_t    job_q;
  llr_result_t llr_q;
  logic        inputs_open;
  logic        job_ready;
  logic        job_take;
  logic        stop;
  logic        cmpl_valid;
  cmpl_t       cmpl;

  assign inputs_open = job_active_q && !job_end_sent_q;
  assign job_take    = job_valid_q && job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q   <= 1'b0;
      job_end_sent_q <= 1'b0;
      job_valid_q    <= 1'b0;
    end else begin
      if (!job_active_q && job_start) begin
        job_active_q <= 1'b1;
      end else if (cmpl_valid) begin
        job_active_q <= 1'b0;
      end

      if (!job_active_q) begin
        job_end_sent_q <= 1'b0;
      end else if (inputs_open && job_end_request) begin
        job_end_sent_q <= 1'b1;
      end

      if (!job_valid_q) begin
        job_valid_q <= inputs_open && job_end_request;
      end else if (job_ready) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!job_valid_q) begin
      job_q                  <= job_end_free;
      job_q.result_base[2:0] <= '0;
      llr_q                  <= llr_free;
    end
  end

  // Histogram reads return in order, at the earliest one cycle after they are taken
  logic       hist_read_valid;
  logic [2:0] hist_pending_q;
  logic       hist_data_valid;

  assign hist_data_valid = hist_data_request && (hist_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_pending_q <= '0;
    end else begin
      hist_pending_q <= hist_pending_q + 3'(hist_read_valid && hist_ready) - 3'(hist_data_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Record and window sources
  // ---------------------------------------------------------------------------
  // Each stands in for a source with the cursor it uses, loaded with a free
  // aligned segment while the job is open. Its beats are offered freely once
  // granted and dropped on a stop.
  logic [Sources-1:0]                    source_burst_valid;
  logic [Sources-1:0]                    source_burst_grant;
  logic [Sources-1:0][  AxiAddrBits-1:0] source_burst_addr;
  logic [Sources-1:0][BurstBeatBits-1:0] source_burst_beats;
  logic [Sources-1:0]                    source_beat_valid;
  logic [Sources-1:0]                    source_beat_take;
  logic [Sources-1:0][     BeatBits-1:0] source_beat_data;
  logic [Sources-2:0]                    segment_load;
  logic [Sources-2:0]                    segment_idle;
  logic [Sources-2:0][BeatIndexBits-1:0] owed_q;
  logic [Sources-2:0]                    stand_in_idle;
  logic                                  sources_idle;

  for (genvar source = 0; source < Sources - 1; source++) begin : g_source
    assign segment_load[source] = segment_request[source] && inputs_open && !stop
                                && segment_idle[source] && (owed_q[source] == '0);

    ryg_writer_cursor u_cursor (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear      (stop),
        .load       (segment_load[source]),
        .load_addr  ({segment_addr[source][AxiAddrBits-1:3], 3'b000}),
        .load_beats (segment_beats[source]),
        .burst_valid(source_burst_valid[source]),
        .burst_grant(source_burst_grant[source]),
        .burst_addr (source_burst_addr[source]),
        .burst_beats(source_burst_beats[source]),
        .idle       (segment_idle[source])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q[source] <= '0;
      end else if (stop) begin
        owed_q[source] <= '0;
      end else begin
        owed_q[source] <= owed_q[source]
                        + (source_burst_grant[source]
                           ? BeatIndexBits'(source_burst_beats[source]) : '0)
                        - BeatIndexBits'(source_beat_take[source]);
      end
    end

    assign source_beat_valid[source] = (owed_q[source] != '0) && source_beat_request[source];
    assign source_beat_data[source]  = '0;
    assign stand_in_idle[source]     = segment_idle[source] && (owed_q[source] == '0);
  end

  assign sources_idle = &stand_in_idle;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  localparam int unsigned SourceJob = Sources - 1;

  logic                   writes_idle;
  logic                   arbiter_idle;
  logic                   axi_idle;
  logic                   response_error;
  logic                   job_busy;
  logic                   hist_release;
  logic [BinAddrBits-1:0] hist_read_bin;
  logic                   buffer_beat_valid;
  logic                   buffer_beat_ready;
  logic [   BeatBits-1:0] buffer_beat_data;
  logic                   buffer_beat_last;
  logic                   buffer_burst_valid;
  logic                   buffer_burst_ready;
  logic [AxiAddrBits-1:0] buffer_burst_addr;
  logic [    LenBits-1:0] buffer_burst_len;
  logic [  AxiIdBits-1:0] axi_awid;
  logic [AxiAddrBits-1:0] axi_awaddr;
  logic [ AxiLenBits-1:0] axi_awlen;
  logic [            2:0] axi_awsize;
  logic [            1:0] axi_awburst;
  logic [            3:0] axi_awcache;
  logic [            2:0] axi_awprot;
  logic                   axi_awvalid;
  logic [AxiDataBits-1:0] axi_wdata;
  logic [            7:0] axi_wstrb;
  logic                   axi_wlast;
  logic                   axi_wvalid;
  logic                   axi_bvalid;
  logic                   axi_bready;

  assign writes_idle = arbiter_idle && axi_idle;

  ryg_writer_job u_job (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_engine_abort      (abort_request),
      .queue_wr_job_active    (job_active_q),
      .stop                   (stop),
      .sweep_wr_job_valid     (job_valid_q),
      .wr_sweep_job_ready     (job_ready),
      .sweep_wr_job           (job_q),
      .llr_wr_result          (llr_q),
      .wr_hist_read_valid     (hist_read_valid),
      .hist_wr_read_ready     (hist_ready),
      .wr_hist_read_bin       (hist_read_bin),
      .hist_wr_read_data_valid(hist_data_valid),
      .hist_wr_read_data      (hist_data),
      .wr_hist_release        (hist_release),
      .wr_queue_cmpl_valid    (cmpl_valid),
      .wr_queue_cmpl          (cmpl),
      .sources_idle           (sources_idle),
      .writes_idle            (writes_idle),
      .response_error         (response_error),
      .busy                   (job_busy),
      .burst_valid            (source_burst_valid[SourceJob]),
      .burst_grant            (source_burst_grant[SourceJob]),
      .burst_addr             (source_burst_addr[SourceJob]),
      .burst_beats            (source_burst_beats[SourceJob]),
      .beat_valid             (source_beat_valid[SourceJob]),
      .beat_take              (source_beat_take[SourceJob]),
      .beat_data              (source_beat_data[SourceJob])
  );

  ryg_writer_arbiter #(
      .Sources(Sources)
  ) u_arbiter (
      .clk               (clk),
      .rst_n             (rst_n),
      .stop              (stop),
      .burst_valid       (source_burst_valid),
      .burst_grant       (source_burst_grant),
      .burst_addr        (source_burst_addr),
      .burst_beats       (source_burst_beats),
      .beat_valid        (source_beat_valid),
      .beat_take         (source_beat_take),
      .beat_data         (source_beat_data),
      .buffer_beat_valid (buffer_beat_valid),
      .buffer_beat_ready (buffer_beat_ready),
      .buffer_beat_data  (buffer_beat_data),
      .buffer_beat_last  (buffer_beat_last),
      .buffer_burst_valid(buffer_burst_valid),
      .buffer_burst_ready(buffer_burst_ready),
      .buffer_burst_addr (buffer_burst_addr),
      .buffer_burst_len  (buffer_burst_len),
      .idle              (arbiter_idle)
  );

  ryg_writer_axi u_axi (
      .clk               (clk),
      .rst_n             (rst_n),
      .stop              (stop),
      .buffer_beat_valid (buffer_beat_valid),
      .buffer_beat_ready (buffer_beat_ready),
      .buffer_beat_data  (buffer_beat_data),
      .buffer_beat_last  (buffer_beat_last),
      .buffer_burst_valid(buffer_burst_valid),
      .buffer_burst_ready(buffer_burst_ready),
      .buffer_burst_addr (buffer_burst_addr),
      .buffer_burst_len  (buffer_burst_len),
      .axi_awid          (axi_awid),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_awsize        (axi_awsize),
      .axi_awburst       (axi_awburst),
      .axi_awcache       (axi_awcache),
      .axi_awprot        (axi_awprot),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (awready),
      .axi_wdata         (axi_wdata),
      .axi_wstrb         (axi_wstrb),
      .axi_wlast         (axi_wlast),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (wready),
      .axi_bid           ('0),
      .axi_bresp         (bresp),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .response_error    (response_error),
      .idle              (axi_idle)
  );

  // ---------------------------------------------------------------------------
  // AXI4 slave model
  // ---------------------------------------------------------------------------
  // A response may come once a burst has both its AW and its last W beat.
  // A burst owes its W beats from the first cycle its AW is offered, which may
  // be before AWREADY. Each such AW enters a queue of lengths, and W beats are
  // counted against its head.
  logic                                     aw_fire;
  logic                                     aw_new;
  logic                                     aw_held_q;
  logic                                     w_fire;
  logic                                     b_fire;
  logic [    CountBits-1:0]                 aw_open_q;
  logic [    CountBits-1:0]                 b_due_q;
  logic [    CountBits-1:0]                 w_owed_q;
  logic [    CountBits-1:0]                 w_owed;
  logic [LenQueueDepth-1:0][AxiLenBits-1:0] len_queue_q;
  logic [   LenPtrBits-1:0]                 len_read_q;
  logic [   LenPtrBits-1:0]                 len_write_q;
  logic [   AxiLenBits-1:0]                 w_beat_q;
  logic                                     w_last_expected;

  assign aw_fire = axi_awvalid && awready;
  assign aw_new = axi_awvalid && !aw_held_q;
  assign w_owed = w_owed_q + (aw_new ? CountBits'(axi_awlen) + 1'b1 : '0);
  assign w_fire = axi_wvalid && wready;
  assign axi_bvalid = b_request && (b_due_q != '0) && (aw_open_q != '0);
  assign b_fire = axi_bvalid && axi_bready;
  assign w_last_expected = (w_beat_q == len_queue_q[len_read_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q   <= 1'b0;
      aw_open_q   <= '0;
      b_due_q     <= '0;
      w_owed_q    <= '0;
      len_queue_q <= '0;
      len_read_q  <= '0;
      len_write_q <= '0;
      w_beat_q    <= '0;
    end else begin
      aw_held_q <= axi_awvalid && !awready;
      aw_open_q <= aw_open_q + CountBits'(aw_fire) - CountBits'(b_fire);
      b_due_q   <= b_due_q + CountBits'(w_fire && axi_wlast) - CountBits'(b_fire);
      w_owed_q  <= w_owed - CountBits'(w_fire);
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

  // ---------------------------------------------------------------------------
  // Tracked burst
  // ---------------------------------------------------------------------------
  // One burst, chosen freely as its AW is first offered, is followed with the
  // W beats still owed ahead of it. Once they are sent, its own beats must end
  // with WLAST exactly at its AWLEN.
  logic                 tracking_q;
  logic [CountBits-1:0] track_ahead_q;
  logic [  LenBits-1:0] track_len_q;
  logic [  LenBits-1:0] track_sent_q;
  logic                 track_start;
  logic                 track_beat;

  assign track_start  = track_request && aw_new && !tracking_q;
  assign track_beat   = tracking_q && (track_ahead_q == '0) && w_fire;
  assign tracked_done = track_beat && (track_sent_q == track_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      track_ahead_q <= '0;
      track_len_q   <= '0;
      track_sent_q  <= '0;
    end else if (track_start) begin
      tracking_q    <= 1'b1;
      track_ahead_q <= w_owed_q - CountBits'(w_fire);
      track_len_q   <= LenBits'(axi_awlen);
      track_sent_q  <= '0;
    end else if (tracking_q && w_fire) begin
      if (track_ahead_q != '0) begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end else if (tracked_done) begin
        tracking_q <= 1'b0;
      end else begin
        track_sent_q <= track_sent_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job model
  // ---------------------------------------------------------------------------
  // A job end accepted and not yet completed is pending. Quiet is set by a
  // completion and cleared by any segment or job end the writer takes, so a
  // burst issued while quiet would belong to a job already completed.
  logic                 job_pending_q;
  logic [JobIdBits-1:0] job_pending_id_q;
  logic                 quiet_q;
  logic                 input_taken;

  assign input_taken = (segment_load != '0) || job_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_pending_q    <= 1'b0;
      job_pending_id_q <= '0;
      quiet_q          <= 1'b1;
    end else begin
      if (job_take) begin
        job_pending_q    <= 1'b1;
        job_pending_id_q <= job_q.job_id;
      end else if (cmpl_valid) begin
        job_pending_q <= 1'b0;
      end

      if (input_taken) begin
        quiet_q <= 1'b0;
      end else if (cmpl_valid) begin
        quiet_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach, for the testbench
  // ---------------------------------------------------------------------------
  assign job_active        = job_active_q;
  assign aw_seen           = aw_fire;
  assign w_last_seen       = w_fire && axi_wlast;
  assign cmpl_seen         = cmpl_valid;
  assign aborted_cmpl_seen = cmpl_valid && (cmpl.status == StatusAborted);
  assign buffer_full       = !buffer_beat_ready;

  // A W beat taken while every accepted burst has all its beats is early
  logic signed [CountBits-1:0] aw_unfinished_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_unfinished_q <= '0;
    end else begin
      aw_unfinished_q <= aw_unfinished_q + CountBits'(aw_fire) - CountBits'(w_fire && axi_wlast);
    end
  end

  assign w_early_seen = w_fire && (aw_unfinished_q <= 0);

  // ---------------------------------------------------------------------------
  // Internal state used by the properties and the inductive lemmas
  // ---------------------------------------------------------------------------
  // Beats in the buffer are placed by their position from its head: first
  // the beats owed to the burst on AW and the accepted bursts, with the last
  // of the burst on AW at the end, then the queued commands in order and the
  // burst the arbiter is filling.
  logic                                          aborting_q;
  logic                                          aw_valid_q;
  logic [         LenBits-1:0]                   aw_len_q;
  logic [     AxiAddrBits-1:0]                   aw_addr_q;
  logic [       CountBits-1:0]                   w_credit;
  logic                                          w_valid_q;
  logic                                          w_last_q;
  logic [       CountBits-1:0]                   outstanding;
  logic [ BufferCountBits-1:0]                   buffer_count;
  logic [   BufferPtrBits-1:0]                   buffer_read_ptr;
  logic [   BufferPtrBits-1:0]                   buffer_write_ptr;
  logic [     BufferBeats-1:0]                   buffer_last;
  logic [CommandCountBits-1:0]                   command_count;
  logic [  CommandPtrBits-1:0]                   command_read_ptr;
  logic [  CommandPtrBits-1:0]                   command_write_ptr;
  logic [    CommandDepth-1:0][     LenBits-1:0] command_len;
  logic [    CommandDepth-1:0][BoundaryBits-1:0] command_addr;
  logic                                          arbiter_busy;
  logic [   BurstBeatBits-1:0]                   arbiter_left;
  logic [   BurstBeatBits-1:0]                   arbiter_beats;
  logic [     AxiAddrBits-1:0]                   arbiter_addr;
  logic [      BoundaryBits:0]                   aw_last_byte;

  assign aborting_q        = u_job.aborting_q;
  assign aw_valid_q        = u_axi.aw_valid_q;
  assign aw_len_q          = u_axi.aw_len_q;
  assign aw_addr_q         = u_axi.aw_addr_q;
  assign w_credit          = CountBits'(u_axi.w_credit_q);
  assign w_valid_q         = u_axi.w_valid_q;
  assign w_last_q          = u_axi.w_last_q;
  assign outstanding       = CountBits'(u_axi.outstanding_q);
  assign buffer_count      = u_axi.u_beat_fifo.count_q;
  assign buffer_read_ptr   = u_axi.u_beat_fifo.read_ptr_q;
  assign buffer_write_ptr  = u_axi.u_beat_fifo.write_ptr_q;
  assign command_count     = u_axi.u_command_fifo.count_q;
  assign command_read_ptr  = u_axi.u_command_fifo.read_ptr_q;
  assign command_write_ptr = u_axi.u_command_fifo.write_ptr_q;
  assign arbiter_busy      = u_arbiter.busy_q;
  assign arbiter_left      = u_arbiter.left_q;
  assign arbiter_beats     = u_arbiter.beats_q;
  assign arbiter_addr      = u_arbiter.addr_q;

  for (genvar slot = 0; slot < BufferBeats; slot++) begin : g_buffer_slot
    assign buffer_last[slot] = u_axi.u_beat_fifo.entry_q[slot][BeatBits];
  end

  for (genvar slot = 0; slot < CommandDepth; slot++) begin : g_command_slot
    assign command_len[slot]  = u_axi.u_command_fifo.entry_q[slot][LenBits-1:0];
    assign command_addr[slot] = u_axi.u_command_fifo.entry_q[slot][LenBits+:BoundaryBits];
  end

  // Job state and an empty write path
  localparam logic [2:0] JobStateIdle = 3'd0;
  localparam logic [2:0] JobStateResponse = 3'd4;

  logic [2:0] job_state;
  logic       writer_empty;

  assign job_state = u_job.state_q;
  assign writer_empty = (outstanding == '0) && (w_credit == '0) && !w_valid_q && !aw_valid_q
                      && (buffer_count == '0) && (command_count == '0) && !arbiter_busy
                      && u_job.cursor_idle;

  assign aw_last_byte = (BoundaryBits + 1)'(axi_awaddr[BoundaryBits-1:0])
                      + (BoundaryBits + 1)'({axi_awlen, 3'b111});

  // A burst of beats at addr stays inside its 4 KB block
  function automatic logic burst_fits(input logic [BoundaryBits-1:0] addr,
                                      input logic [BurstBeatBits-1:0] beats);
    return (addr[2:0] == '0) && (beats != '0) && (beats <= BurstBeatBits'(AxiBurstMax))
        && ((BoundaryBits + 1)'(addr) + (BoundaryBits + 1)'({beats, 3'b000})
            <= (BoundaryBits + 1)'(1 << BoundaryBits));
  endfunction

  // Last flags and count of the buffer, from the position of each burst. A
  // slot is known when it lies in the tracked burst or behind the beats owed,
  // and carries WLAST exactly at the end of its burst.
  logic [ BufferBeats-1:0]                last_expected;
  logic [ BufferBeats-1:0]                last_known;
  logic [   CountBits-1:0]                beats_placed;
  logic [   CountBits-1:0]                track_start_pos;
  logic [   CountBits-1:0]                track_popped;
  logic [   CountBits-1:0]                track_end;
  logic [   CountBits-1:0]                aw_end;
  logic [CommandDepth-1:0][CountBits-1:0] command_end;
  logic [CommandDepth-1:0]                command_queued;
  logic                                   track_buffered;

  assign track_popped    = (track_ahead_q == '0) ? CountBits'(track_sent_q) + CountBits'(w_valid_q)
                                                 : '0;
  assign track_start_pos = (track_ahead_q == '0) ? '0 : track_ahead_q - CountBits'(w_valid_q);
  assign track_end = track_start_pos + CountBits'(track_len_q) - track_popped;
  assign aw_end = w_credit - 1'b1;
  assign track_buffered = tracking_q && (track_popped <= CountBits'(track_len_q));

  always_comb begin
    logic [     CountBits-1:0] placed;
    logic [CommandPtrBits-1:0] entry;

    placed = w_credit;
    for (int unsigned queued = 0; queued < CommandDepth; queued++) begin
      entry                  = command_read_ptr + CommandPtrBits'(queued);
      command_queued[queued] = (queued < command_count);
      command_end[queued]    = placed + CountBits'(command_len[entry]);
      if (command_queued[queued]) begin
        placed = placed + CountBits'(command_len[entry]) + 1'b1;
      end
    end
    if (arbiter_busy) begin
      placed = placed + CountBits'(arbiter_beats) - CountBits'(arbiter_left);
    end
    beats_placed = placed;
  end

  always_comb begin
    logic [CountBits-1:0] position;

    for (int unsigned slot = 0; slot < BufferBeats; slot++) begin
      position = CountBits'(BufferPtrBits'(BufferPtrBits'(slot) - buffer_read_ptr));
      last_known[slot] = (track_buffered && (position >= track_start_pos) && (position <= track_end))
                       || ((position >= w_credit) && (position < beats_placed));
      last_known[slot] = last_known[slot]
                       || (aw_valid_q && (w_credit != '0) && (position == aw_end));
      last_expected[slot] = (track_buffered && (position == track_end))
                          || (aw_valid_q && (w_credit != '0) && (position == aw_end));
      for (int unsigned queued = 0; queued < CommandDepth; queued++) begin
        if (command_queued[queued] && (position == command_end[queued])) begin
          last_expected[slot] = 1'b1;
        end
      end
    end
  end

  // An offered burst is inside what is left of its segment
  function automatic logic cursor_left(input logic valid, input logic [BurstBeatBits-1:0] beats,
                                       input logic [BeatIndexBits-1:0] remaining);
    return !valid || ((beats != '0) && (BeatIndexBits'(beats) <= remaining));
  endfunction

  logic commands_fit;
  logic sources_fit;
  logic aw_fits;
  logic arbiter_fits;

  assign aw_fits = burst_fits(aw_addr_q[BoundaryBits-1:0], BurstBeatBits'(aw_len_q) + 1'b1);
  assign arbiter_fits = burst_fits(
      arbiter_addr[BoundaryBits-1:0], arbiter_beats
  ) && (arbiter_left != '0) && (arbiter_left <= arbiter_beats);

  always_comb begin
    commands_fit = 1'b1;
    for (int unsigned queued = 0; queued < CommandDepth; queued++) begin
      if ((queued < command_count) && !burst_fits(
              command_addr[CommandPtrBits'(command_read_ptr+queued)],
              BurstBeatBits'(command_len[CommandPtrBits'(command_read_ptr+queued)]) + 1'b1
          )) begin
        commands_fit = 1'b0;
      end
    end
    sources_fit = 1'b1;
    for (int unsigned source = 0; source < Sources; source++) begin
      if (source_burst_valid[source] && !burst_fits(
              source_burst_addr[source][BoundaryBits-1:0], source_burst_beats[source]
          )) begin
        sources_fit = 1'b0;
      end
    end
  end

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
  // Each task of the script defines the claims it proves and the lemma
  // groups that close their induction.
  always_comb begin
    if (rst_n) begin
`ifdef WRITER_SHAPE
      // Burst shape
      p_aw_len : assert (!axi_awvalid || (axi_awlen < AxiLenBits'(AxiBurstMax)));
      p_aw_boundary :
      assert (!axi_awvalid ||
          ((aw_last_byte < (BoundaryBits + 1)'(1 << BoundaryBits)) && (axi_awaddr[2:0] == '0)));
`endif
`ifdef WRITER_BUFFER
      // Bursts whole in the buffer
      p_aw_buffered :
      assert (!axi_awvalid || (CountBits'(buffer_count) + CountBits'(w_valid_q) >= w_owed));
`endif
`ifdef WRITER_OWED
      // Beats owed and responses outstanding
      p_w_owed : assert (!axi_wvalid || (w_owed != '0));
      p_outstanding : assert (aw_open_q <= CountBits'(OutstandingMax));
`endif
`ifdef WRITER_LAST
      // WLAST of every burst
      p_wlast_tracked : assert (!track_beat || (axi_wlast == (track_sent_q == track_len_q)));
`endif
`ifdef WRITER_CMPL
      // Completion
      p_cmpl_responses :
      assert (!cmpl_valid ||
          ((aw_open_q == '0) && (w_owed_q == '0) && !axi_awvalid && !axi_wvalid));
      p_cmpl_quiet : assert (!quiet_q || !axi_awvalid);
      p_cmpl_job : assert (!cmpl_valid || (job_pending_q && (cmpl.job_id == job_pending_id_q)));
`endif
`ifdef LEMMA_FIFO
      // Inductive lemmas, queue pointers
      l_buffer_fifo :
      assert (buffer_write_ptr == BufferPtrBits'(buffer_read_ptr + BufferPtrBits'(buffer_count)));
      l_command_fifo :
      assert (command_write_ptr ==
          CommandPtrBits'(command_read_ptr + CommandPtrBits'(command_count)));
      l_buffer_bound :
      assert ((buffer_count <= BufferCountBits'(BufferBeats)) &&
          (command_count <= CommandCountBits'(CommandDepth)));
`endif
`ifdef LEMMA_SHAPE
      // Inductive lemmas, burst shape
      l_aw_shape : assert (!aw_valid_q || aw_fits);
      l_arbiter_shape : assert (!arbiter_busy || arbiter_fits);
      l_command_shape : assert (commands_fit);
      l_source_shape : assert (sources_fit);
      l_cursor_align :
      assert ((u_job.u_cursor.addr_q[2:0] == '0) && (g_source[0].u_cursor.addr_q[2:0] == '0) &&
          (g_source[1].u_cursor.addr_q[2:0] == '0));
      l_cursor_left :
      assert (cursor_left(
          u_job.u_cursor.valid_q, u_job.u_cursor.beats_q, u_job.u_cursor.remaining_q
      ) && cursor_left(
          g_source[0].u_cursor.valid_q,
          g_source[0].u_cursor.beats_q,
          g_source[0].u_cursor.remaining_q
      ) && cursor_left(
          g_source[1].u_cursor.valid_q,
          g_source[1].u_cursor.beats_q,
          g_source[1].u_cursor.remaining_q
      ));
      l_job_base :
      assert ((u_job.job_q.result_base[2:0] == '0) &&
          (!job_valid_q || (job_q.result_base[2:0] == '0)));
`endif
`ifdef LEMMA_MODEL
      // Inductive lemmas, slave model
      l_outstanding : assert (outstanding == aw_open_q + CountBits'(aw_valid_q));
      l_open_bound : assert (aw_open_q <= outstanding);
      l_outstanding_max : assert (outstanding <= CountBits'(OutstandingMax));
      l_owed : assert (w_owed == w_credit + CountBits'(w_valid_q));
`endif
`ifdef LEMMA_BUFFER
      // Inductive lemmas, buffer count
      l_credit_bound : assert (w_credit <= CountBits'(buffer_count));
      l_buffer_count :
      assert (aborting_q ? (CountBits'(buffer_count) >= beats_placed)
                         : (CountBits'(buffer_count) == beats_placed));
      l_stopped : assert (!aborting_q || ((command_count == '0) && !arbiter_busy));
`endif
`ifdef LEMMA_LAST
      // Inductive lemmas, tracked burst and last flags
      l_buffer_last : assert ((buffer_last & last_known) == (last_expected & last_known));
      l_track_ahead :
      assert (!tracking_q || (10'(track_ahead_q) + 10'(track_len_q) + 10'd1 <=
          10'(w_owed_q) + 10'(track_sent_q)));
      l_track_reg :
      assert (!(tracking_q && (track_ahead_q == '0) && w_valid_q) ||
          (w_last_q == (track_sent_q == track_len_q)));
      l_track_sent :
      assert (!tracking_q ||
          ((track_sent_q <= track_len_q) && ((track_ahead_q == '0) || (track_sent_q == '0))));
`endif
`ifdef LEMMA_JOB
      // Inductive lemmas, job
      l_job_state : assert (job_state <= JobStateResponse);
      l_job_valid : assert (!job_valid_q || (!job_pending_q && job_active_q && job_end_sent_q));
      l_job_pending : assert (job_pending_q == ((job_state != JobStateIdle) || cmpl_valid));
      l_job_sent : assert (!job_pending_q || (job_active_q && job_end_sent_q));
      l_job_id : assert (!job_pending_q || (job_pending_id_q == u_job.job_q.job_id));
      l_cmpl_idle :
      assert (!cmpl_valid || (writer_empty && (job_state == JobStateIdle) && sources_idle));
      l_quiet :
      assert (!quiet_q || (writer_empty && (job_state == JobStateIdle) && sources_idle &&
          !job_pending_q && !cmpl_valid));
`endif
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{
    axi_awid,
    axi_awsize,
    axi_awburst,
    axi_awcache,
    axi_awprot,
    axi_wdata,
    axi_wstrb,
    hist_read_bin,
    hist_release,
    job_busy,
    buffer_beat_data
  };

endmodule
