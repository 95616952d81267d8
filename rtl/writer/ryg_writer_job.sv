// =============================================================================
// ryg_writer_job.sv
// Job end, histogram dump, job record and completion
// =============================================================================

module ryg_writer_job
  import ryg_pkg::*;
#(
    localparam int unsigned BurstBeatBits = $clog2(AxiBurstMax + 1)
) (
    input logic clk,
    input logic rst_n,

    // Abort
    input  logic regs_engine_abort,
    input  logic queue_wr_job_active,
    output logic stop,

    // Job end and LLR results
    input  logic        sweep_wr_job_valid,
    output logic        wr_sweep_job_ready,
    input  job_end_t    sweep_wr_job,
    input  llr_result_t llr_wr_result,

    // Histogram reads of the DRAIN set
    output logic                        wr_hist_read_valid,
    input  logic                        hist_wr_read_ready,
    output logic      [BinAddrBits-1:0] wr_hist_read_bin,
    input  logic                        hist_wr_read_data_valid,
    input  bin_pair_t                   hist_wr_read_data,
    output logic                        wr_hist_release,

    // Completion
    output logic  wr_queue_cmpl_valid,
    output cmpl_t wr_queue_cmpl,

    // Writer state
    input  logic sources_idle,
    input  logic writes_idle,
    input  logic response_error,
    output logic busy,

    // Bursts
    output logic                     burst_valid,
    input  logic                     burst_grant,
    output logic [  AxiAddrBits-1:0] burst_addr,
    output logic [BurstBeatBits-1:0] burst_beats,

    // Beats
    output logic                beat_valid,
    input  logic                beat_take,
    output logic [BeatBits-1:0] beat_data
);

  // ---------------------------------------------------------------------------
  // Sizes and layouts
  // ---------------------------------------------------------------------------
  localparam int unsigned HistDepth = 8;
  localparam int unsigned HistOutstandingMax = 4;
  localparam int unsigned HistCountBits = $clog2(HistDumpBeats + 1);
  localparam int unsigned PendingBits = $clog2(HistOutstandingMax + 1);
  localparam int unsigned HistFifoCountBits = $clog2(HistDepth + 1);
  localparam int unsigned RecordBeatBits = $clog2(JobRecordBeats);
  localparam int unsigned SumBeatBits = $clog2(RegionCount);

  localparam logic [RecordBeatBits-1:0] BeatHeader = 5'd0;
  localparam logic [RecordBeatBits-1:0] BeatReads = 5'd1;
  localparam logic [RecordBeatBits-1:0] BeatSoft = 5'd2;
  localparam logic [RecordBeatBits-1:0] BeatLlrLow = 5'd3;
  localparam logic [RecordBeatBits-1:0] BeatLlrHigh = 5'd4;
  localparam logic [RecordBeatBits-1:0] BeatZero = 5'd5;
  localparam logic [RecordBeatBits-1:0] BeatSumA = 5'd6;
  localparam logic [RecordBeatBits-1:0] BeatSumB = BeatSumA + RecordBeatBits'(RegionCount);

  typedef struct packed {
    logic [15:0]              zero_high;
    logic [PageCountBits-1:0] pages_done;
    logic [5:0]               zero_low;
    logic                     bisect_found;
    logic                     valley_valid;
    logic                     saturated;
    logic                     held;
    logic                     set_used;
    logic                     set_index;
    status_e                  status;
    logic [JobIdBits-1:0]     job_id;
  } job_header_t;

  typedef struct packed {
    logic [23:0]                 zero;
    logic signed [LevelBits-1:0] bisect_level;
    logic [31:0]                 reads_done;
  } job_reads_t;

  typedef enum logic [2:0] {
    JobIdle,
    JobDrain,
    JobHist,
    JobRecord,
    JobResponse
  } job_state_e;

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  // posted_q is set with the completion and held until the queue drops the
  // job, so an abort that meets the completion leaves it alone and is not
  // taken for the next job.
  logic aborting_q;
  logic posted_q;
  logic abort_now;
  logic post;

  assign abort_now = regs_engine_abort && queue_wr_job_active && !posted_q;
  assign stop = aborting_q || abort_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
      posted_q   <= 1'b0;
    end else begin
      if (post) begin
        aborting_q <= 1'b0;
      end else if (abort_now) begin
        aborting_q <= 1'b1;
      end

      if (post) begin
        posted_q <= 1'b1;
      end else if (!queue_wr_job_active) begin
        posted_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job end
  // ---------------------------------------------------------------------------
  job_state_e                          state_q;
  job_end_t                            job_q;
  status_e                             status_q;
  logic                                llr_valid_q;
  logic signed [        LevelBits-1:0] valley_q;
  logic                                error_q;
  logic                                released_q;
  logic                                release_q;
  logic        [    HistCountBits-1:0] beat_q;
  logic        [    HistCountBits-1:0] hist_issued_q;
  logic        [    HistCountBits-1:0] hist_received_q;
  logic        [      PendingBits-1:0] hist_pending_q;
  logic                                hist_valid_q;
  logic        [      BinAddrBits-1:0] hist_bin_q;
  logic                                cmpl_valid_q;
  cmpl_t                               cmpl_q;
  logic                                job_take;
  logic                                record_wanted;
  logic                                hist_wanted;
  logic                                hist_issue;
  logic                                hist_last_data;
  logic                                hist_done;
  logic                                hist_stopped;
  logic                                record_done;
  logic                                release_now;
  logic                                cursor_load;
  logic        [      AxiAddrBits-1:0] cursor_addr;
  logic        [    BeatIndexBits-1:0] cursor_beats;
  logic                                cursor_idle;
  logic                                hist_fifo_valid;
  bin_pair_t                           hist_fifo_data;
  logic        [HistFifoCountBits-1:0] hist_fifo_count;
  logic                                hist_fifo_ready;
  status_e                             job_status;
  status_e                             final_status;

  assign wr_sweep_job_ready = (state_q == JobIdle);
  assign job_take = sweep_wr_job_valid && wr_sweep_job_ready;

  assign record_wanted = (status_q != StatusInvalid) && (status_q != StatusAborted) && !stop;
  assign hist_wanted = (status_q == StatusOk) && job_q.hist_dump && !stop;

  // Histogram reads, at most four outstanding and never more than the buffer takes
  assign hist_issue = (state_q == JobHist) && !stop
                    && (hist_issued_q != HistCountBits'(HistDumpBeats))
                    && (!hist_valid_q || hist_wr_read_ready)
                    && (hist_pending_q != PendingBits'(HistOutstandingMax))
                    && ((HistFifoCountBits'(hist_pending_q) + hist_fifo_count)
                        < HistFifoCountBits'(HistDepth));

  assign hist_last_data = hist_wr_read_data_valid
                        && (hist_received_q == HistCountBits'(HistDumpBeats - 1));
  assign hist_done = (state_q == JobHist) && beat_take
                   && (beat_q == HistCountBits'(HistDumpBeats - 1));
  assign hist_stopped = (state_q == JobHist) && stop && (hist_pending_q == '0);
  assign record_done = (state_q == JobRecord) && beat_take
                     && (beat_q == HistCountBits'(JobRecordBeats - 1));

  // Release once the dump reads are in, or when the drain skips the dump
  always_comb begin
    release_now = 1'b0;
    if (!released_q) begin
      if (state_q == JobDrain) begin
        release_now = sources_idle && !hist_wanted && (status_q != StatusInvalid);
      end else if (state_q == JobHist) begin
        release_now = (hist_last_data && !stop) || hist_stopped;
      end
    end
  end

  // Segment of the next state
  always_comb begin
    cursor_load  = 1'b0;
    cursor_addr  = job_q.result_base + JobRecordOffset;
    cursor_beats = BeatIndexBits'(JobRecordBeats);
    if ((state_q == JobDrain) && sources_idle) begin
      if (hist_wanted) begin
        cursor_load  = 1'b1;
        cursor_addr  = job_q.result_base + HistDumpOffset;
        cursor_beats = BeatIndexBits'(HistDumpBeats);
      end else begin
        cursor_load = record_wanted;
      end
    end else if (hist_done) begin
      cursor_load = record_wanted;
    end
  end

  assign post = (state_q == JobResponse) && sources_idle && writes_idle && cursor_idle
              && (hist_pending_q == '0) && !release_q;

  // Status before the abort override, also carried by the job record
  assign job_status = ((status_q == StatusOk) && error_q) ? StatusAxiWriteError : status_q;
  assign final_status = stop ? StatusAborted : job_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= JobIdle;
      job_q       <= '0;
      status_q    <= StatusOk;
      llr_valid_q <= 1'b0;
      valley_q    <= '0;
      beat_q      <= '0;
    end else begin
      case (state_q)
        JobIdle: begin
          if (job_take) begin
            state_q     <= JobDrain;
            job_q       <= sweep_wr_job;
            status_q    <= stop ? StatusAborted : sweep_wr_job.status;
            llr_valid_q <= sweep_wr_job.llr && llr_wr_result.valid;
            valley_q    <= llr_wr_result.valley;
          end
        end
        JobDrain: begin
          beat_q <= '0;
          if (sources_idle) begin
            if (hist_wanted) begin
              state_q <= JobHist;
            end else if (record_wanted) begin
              state_q <= JobRecord;
            end else begin
              state_q <= JobResponse;
            end
          end
        end
        JobHist: begin
          if (beat_take) begin
            beat_q <= beat_q + 1'b1;
          end
          if (hist_done) begin
            beat_q  <= '0;
            state_q <= record_wanted ? JobRecord : JobResponse;
          end else if (hist_stopped) begin
            state_q <= JobResponse;
          end
        end
        JobRecord: begin
          if (beat_take) begin
            beat_q <= beat_q + 1'b1;
          end
          if (record_done || stop) begin
            state_q <= JobResponse;
          end
        end
        JobResponse: begin
          if (post) begin
            state_q <= JobIdle;
          end
        end
        default: begin
          state_q <= JobIdle;
        end
      endcase

      if ((state_q != JobIdle) && abort_now) begin
        status_q <= StatusAborted;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram read stream
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_issued_q   <= '0;
      hist_received_q <= '0;
      hist_pending_q  <= '0;
      hist_valid_q    <= 1'b0;
      hist_bin_q      <= '0;
    end else begin
      if (state_q == JobDrain) begin
        hist_issued_q   <= '0;
        hist_received_q <= '0;
      end else begin
        if (hist_issue) begin
          hist_issued_q <= hist_issued_q + 1'b1;
        end
        if (hist_wr_read_data_valid) begin
          hist_received_q <= hist_received_q + 1'b1;
        end
      end

      if (hist_issue) begin
        hist_valid_q <= 1'b1;
        hist_bin_q   <= hist_issued_q;
      end else if (hist_wr_read_ready) begin
        hist_valid_q <= 1'b0;
      end

      if (hist_issue != hist_wr_read_data_valid) begin
        hist_pending_q <= hist_issue ? hist_pending_q + 1'b1 : hist_pending_q - 1'b1;
      end
    end
  end

  assign wr_hist_read_valid = hist_valid_q;
  assign wr_hist_read_bin   = hist_bin_q;

  // Read data cannot be stalled, so it lands in a buffer sized by the credit above
  ryg_fifo #(
      .Width($bits(bin_pair_t)),
      .Depth(HistDepth)
  ) u_hist_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (stop),
      .push_valid(hist_wr_read_data_valid && !stop),
      .push_ready(hist_fifo_ready),
      .push_data (hist_wr_read_data),
      .pop_valid (hist_fifo_valid),
      .pop_ready (beat_take && (state_q == JobHist)),
      .pop_data  (hist_fifo_data),
      .count     (hist_fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Release, errors and completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q   <= 1'b0;
      release_q    <= 1'b0;
      error_q      <= 1'b0;
      cmpl_valid_q <= 1'b0;
      cmpl_q       <= '0;
    end else begin
      release_q <= release_now;
      if (post) begin
        released_q <= 1'b0;
      end else if (release_now) begin
        released_q <= 1'b1;
      end

      if (post) begin
        error_q <= 1'b0;
      end else if (response_error) begin
        error_q <= 1'b1;
      end

      cmpl_valid_q <= post;
      if (post) begin
        cmpl_q.job_id    <= job_q.job_id;
        cmpl_q.status    <= final_status;
        cmpl_q.set_index <= job_q.set_index;
        cmpl_q.set_used  <= job_q.set_used;
        cmpl_q.held      <= job_q.held;
        cmpl_q.saturated <= job_q.saturated;
        cmpl_q.valley    <= '0;
        if (llr_valid_q) begin
          cmpl_q.valley <= valley_q;
        end
        cmpl_q.bisect_level <= job_q.bisect_level;
        cmpl_q.bisect_found <= job_q.bisect_found;
        cmpl_q.valley_valid <= llr_valid_q;
        cmpl_q.reserved     <= '0;
        cmpl_q.pages_done   <= job_q.pages_done;
      end
    end
  end

  assign wr_hist_release     = release_q;
  assign wr_queue_cmpl_valid = cmpl_valid_q;
  assign wr_queue_cmpl       = cmpl_q;

  assign busy                = (state_q != JobIdle) || aborting_q || (hist_pending_q != '0);

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  ryg_writer_cursor u_cursor (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (stop),
      .load       (cursor_load),
      .load_addr  (cursor_addr),
      .load_beats (cursor_beats),
      .burst_valid(burst_valid),
      .burst_grant(burst_grant),
      .burst_addr (burst_addr),
      .burst_beats(burst_beats),
      .idle       (cursor_idle)
  );

  // ---------------------------------------------------------------------------
  // Job record beats
  // ---------------------------------------------------------------------------
  job_header_t                   job_header;
  job_reads_t                    job_reads;
  logic        [   BeatBits-1:0] record_beat;
  logic        [SumBeatBits-1:0] sum_index;

  always_comb begin
    job_header              = '0;
    job_header.job_id       = job_q.job_id;
    job_header.status       = job_status;
    job_header.set_index    = job_q.set_index;
    job_header.set_used     = job_q.set_used;
    job_header.held         = job_q.held;
    job_header.saturated    = job_q.saturated;
    job_header.valley_valid = llr_valid_q;
    job_header.bisect_found = job_q.bisect_found;
    job_header.pages_done   = job_q.pages_done;

    job_reads               = '0;
    job_reads.reads_done    = job_q.reads_done;
    job_reads.bisect_level  = job_q.bisect_level;
  end

  assign sum_index = beat_q[SumBeatBits-1:0] - SumBeatBits'(BeatSumA);

  // LLR beats read the unit's held result, which stays put until the next job
  always_comb begin
    record_beat = '0;
    if (beat_q[RecordBeatBits-1:0] == BeatHeader) begin
      record_beat = job_header;
    end else if (beat_q[RecordBeatBits-1:0] == BeatReads) begin
      record_beat = job_reads;
    end else if (llr_valid_q) begin
      if (beat_q[RecordBeatBits-1:0] == BeatSoft) begin
        record_beat = {llr_wr_result.soft_level, llr_wr_result.valley};
      end else if (beat_q[RecordBeatBits-1:0] == BeatLlrLow) begin
        record_beat = BeatBits'(llr_wr_result.llr[RegionCount/2-1:0]);
      end else if (beat_q[RecordBeatBits-1:0] == BeatLlrHigh) begin
        record_beat = BeatBits'(llr_wr_result.llr[RegionCount-1:RegionCount/2]);
      end else if (beat_q[RecordBeatBits-1:0] == BeatZero) begin
        record_beat = BeatBits'({llr_wr_result.zero_b, llr_wr_result.zero_a});
      end else if (beat_q[RecordBeatBits-1:0] < BeatSumB) begin
        record_beat = BeatBits'(llr_wr_result.sum_a[sum_index]);
      end else begin
        record_beat = BeatBits'(llr_wr_result.sum_b[sum_index]);
      end
    end
  end

  assign beat_valid = (state_q == JobHist) ? hist_fifo_valid : (state_q == JobRecord);
  assign beat_data  = (state_q == JobHist) ? hist_fifo_data : record_beat;

  logic unused_inputs;
  assign unused_inputs = ^{
    job_q.write_record,
    job_q.status,
    job_q.llr,
    hist_fifo_ready,
    beat_q[HistCountBits-1:RecordBeatBits]
  };

endmodule
