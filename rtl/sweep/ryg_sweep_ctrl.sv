// =============================================================================
// ryg_sweep_ctrl.sv
// Sweep controller, job flow from descriptor to job end
// =============================================================================

module ryg_sweep_ctrl
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_engine_abort,

    // Job queue
    input  logic  queue_sweep_job_valid,
    input  desc_t queue_sweep_job,
    output logic  sweep_queue_job_ready,
    output logic  sweep_queue_halt,
    input  logic  queue_sweep_job_live,

    // Sequencer
    output logic                              sweep_seq_req_valid,
    output seq_req_t                          sweep_seq_req,
    input  logic                              seq_sweep_req_ready,
    input  logic                              seq_sweep_idle,
    input  logic                              seq_sweep_timeout,
    input  logic                              seq_sweep_restore_timeout,
    output logic         [LevelEntryBits-1:0] sweep_seq_level_select,
    input  level_entry_t                      seq_sweep_level_entry,
    output logic                              sweep_unit_stop,
    output logic                              sweep_seq_stop,

    // Delta engine
    input logic                     dlt_sweep_read_done,
    input logic [CellCountBits-1:0] dlt_sweep_conducting,
    input logic                     dlt_sweep_length_error,
    input logic                     dlt_sweep_idle,

    // Histogram RAM
    output logic sweep_hist_acquire,
    output logic sweep_hist_hold,
    // The delta engine's read credit already waits for the cleared set
    // verilator lint_off UNUSEDSIGNAL
    input  logic hist_sweep_set_ready,
    // verilator lint_on UNUSEDSIGNAL
    input  logic hist_sweep_set_index,
    input  logic hist_sweep_set_owned,
    output logic sweep_hist_drain,
    input  logic hist_sweep_update_idle,
    input  logic hist_sweep_saturated,

    // Reference fetch
    output logic       sweep_fetch_req_valid,
    input  logic       fetch_sweep_req_ready,
    output fetch_req_t sweep_fetch_req,
    input  logic       fetch_sweep_error,

    // LLR unit
    output logic     sweep_llr_start,
    output llr_req_t sweep_llr_req,
    input  logic     llr_sweep_done,

    // Result writer
    output logic         sweep_wr_page_valid,
    input  logic         wr_sweep_page_ready,
    output page_record_t sweep_wr_page,
    output logic         sweep_wr_job_valid,
    input  logic         wr_sweep_job_ready,
    output job_end_t     sweep_wr_job,

    // Registers
    output logic sweep_regs_busy,
    output logic sweep_regs_page_done
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PageBlockBits = 20;
  localparam int unsigned RefStrideBits = 32;
  localparam int unsigned TargetSumBits = BisectTargetBits + RepeatBits;
  localparam int unsigned PageQueueDepth = 2;
  localparam int unsigned PageSlots = PageQueueDepth + 1;
  localparam int unsigned PageSlotBits = $clog2(PageSlots + 1);
  localparam int unsigned PageQueueCountBits = $clog2(PageQueueDepth + 1);
  localparam logic signed [LevelBits-1:0] NoLevel = '0;

  localparam logic [LevelEntryBits-1:0] LevelBaseSlc = LevelEntryBits'(0);
  localparam logic [LevelEntryBits-1:0] LevelBaseMlc = LevelEntryBits'(1);
  localparam logic [LevelEntryBits-1:0] LevelBaseTlc = LevelEntryBits'(4);
  localparam logic [LevelEntryBits-1:0] LevelBaseQlc = LevelEntryBits'(11);

  typedef enum logic [3:0] {
    StIdle,
    StLoad,
    StCheck,
    StRun,
    StEndWait,
    StDrain,
    StLlrStart,
    StLlrWait,
    StStop,
    StStopWait,
    StJobEnd
  } state_e;

  // ---------------------------------------------------------------------------
  // Level table index
  // ---------------------------------------------------------------------------
  // A level beyond its mode selects level 0 of the mode, so the index stays
  // inside the table while the check rejects the job.
  function automatic logic [LevelEntryBits-1:0] level_select(cell_mode_e mode, logic [3:0] level);
    logic [LevelEntryBits-1:0] base;
    logic [               3:0] count;
    case (mode)
      ModeSlc: begin
        base  = LevelBaseSlc;
        count = 4'd1;
      end
      ModeMlc: begin
        base  = LevelBaseMlc;
        count = 4'd3;
      end
      ModeTlc: begin
        base  = LevelBaseTlc;
        count = 4'd7;
      end
      ModeQlc: begin
        base  = LevelBaseQlc;
        count = 4'd15;
      end
      default: begin
        base  = LevelBaseSlc;
        count = 4'd0;
      end
    endcase
    level_select = (level < count) ? base + LevelEntryBits'(level) : base;
  endfunction

  // ---------------------------------------------------------------------------
  // Job registers
  // ---------------------------------------------------------------------------
  state_e                             state_q;
  state_e                             state_d;
  logic                               job_ready_q;
  logic                               busy_q;
  desc_t                              desc_q;
  logic         [ LevelEntryBits-1:0] select_q;
  level_entry_t                       entry_q;
  logic         [RepeatIndexBits-1:0] last_repeat_q;
  logic         [      LevelBits-1:0] last_level_q;
  logic         [  PageCountBits-1:0] last_page_q;
  logic         [    AxiAddrBits-1:0] page_base_q;
  logic                               job_take;
  logic                               histogram_job;
  logic                               bisect_job;

  assign job_take      = queue_sweep_job_valid && job_ready_q;
  assign histogram_job = (desc_q.order == OrderAscending) || (desc_q.order == OrderDescending);
  assign bisect_job    = (desc_q.order == OrderBisecting);

  // The level entry is registered the cycle after the index is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q        <= '0;
      select_q      <= '0;
      entry_q       <= '0;
      last_repeat_q <= '0;
      last_level_q  <= '0;
      last_page_q   <= '0;
      page_base_q   <= '0;
    end else begin
      if (job_take) begin
        desc_q   <= queue_sweep_job;
        select_q <= level_select(queue_sweep_job.mode, queue_sweep_job.level_index);
      end
      if (state_q == StLoad) begin
        entry_q       <= seq_sweep_level_entry;
        last_repeat_q <= RepeatIndexBits'(desc_q.repeat_count - 1'b1);
        last_level_q  <= LevelBits'(desc_q.level_count - 1'b1);
        last_page_q   <= desc_q.page_count - 1'b1;
        page_base_q   <= desc_q.result_base + PageBlockOffset;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor check
  // ---------------------------------------------------------------------------
  logic                     check_done;
  logic                     check_invalid;
  logic [ReadIndexBits-1:0] slots_repeat;
  logic [TargetSumBits-1:0] target_repeat;
  logic [PageBlockBits-1:0] page_block_bytes;

  ryg_sweep_desc_check #(
      .PageBlockBits(PageBlockBits)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .check_start     (state_q == StLoad),
      .desc            (desc_q),
      .level_entry     (entry_q),
      .check_done      (check_done),
      .check_invalid   (check_invalid),
      .slots_repeat    (slots_repeat),
      .target_repeat   (target_repeat),
      .page_block_bytes(page_block_bytes)
  );

  // ---------------------------------------------------------------------------
  // Errors and abort
  // ---------------------------------------------------------------------------
  // The first error of a job decides its status, except that an abort
  // overrides any status until the job end has been presented.
  logic    job_live;
  logic    error_seen;
  logic    stop_now;
  logic    stopped_q;
  logic    stop_q;
  logic    halt_q;
  status_e status_q;
  status_e status_d;
  logic    run_start;

  assign job_live = (state_q != StIdle) && (state_q != StJobEnd);
  assign error_seen = regs_engine_abort || seq_sweep_timeout || seq_sweep_restore_timeout ||
                      dlt_sweep_length_error || fetch_sweep_error;
  assign stop_now = (job_live && error_seen && !stopped_q) || (job_take && regs_engine_abort);

  always_comb begin
    status_d = status_q;
    if (job_take) begin
      status_d = regs_engine_abort ? StatusAborted : StatusOk;
    end else if (job_live && regs_engine_abort) begin
      status_d = StatusAborted;
    end else if (job_live && (status_q == StatusOk)) begin
      if (seq_sweep_timeout || seq_sweep_restore_timeout) begin
        status_d = StatusPhyTimeout;
      end else if (dlt_sweep_length_error) begin
        status_d = StatusPhyLength;
      end else if (fetch_sweep_error) begin
        status_d = StatusAxiReadError;
      end else if ((state_q == StCheck) && check_done && check_invalid) begin
        status_d = StatusInvalid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q  <= StatusOk;
      stopped_q <= 1'b0;
      stop_q    <= 1'b0;
      halt_q    <= 1'b0;
    end else begin
      status_q <= status_d;
      stop_q   <= stop_now;
      halt_q   <= job_live && seq_sweep_restore_timeout && !stopped_q;
      if (job_take) begin
        stopped_q <= regs_engine_abort;
      end else if (stop_now) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  logic        requests_done;
  logic [31:0] reads_sent;
  logic [31:0] reads_done;
  logic        track_idle;
  logic        end_ready;
  logic        stop_ready;
  logic        llr_wanted;
  logic        set_used_q;

  assign run_start = (state_q == StCheck) && check_done && !check_invalid && !stop_now;
  assign end_ready = requests_done && seq_sweep_idle && (reads_done == reads_sent) &&
                     dlt_sweep_idle && hist_sweep_update_idle && track_idle;
  assign stop_ready = dlt_sweep_idle && hist_sweep_update_idle && track_idle;
  assign llr_wanted = (status_q == StatusOk) && desc_q.capture.llr && set_used_q;

  always_comb begin
    state_d = state_q;
    if (stop_now) begin
      state_d = StStop;
    end else begin
      case (state_q)
        StIdle: begin
          if (job_take) begin
            state_d = StLoad;
          end
        end
        StLoad: state_d = StCheck;
        StCheck: begin
          if (check_done) begin
            state_d = check_invalid ? StJobEnd : StRun;
          end
        end
        StRun: begin
          if (requests_done) begin
            state_d = StEndWait;
          end
        end
        StEndWait: begin
          if (end_ready) begin
            state_d = StDrain;
          end
        end
        StDrain: state_d = llr_wanted ? StLlrStart : StJobEnd;
        StLlrStart: state_d = StLlrWait;
        StLlrWait: begin
          if (llr_sweep_done) begin
            state_d = StJobEnd;
          end
        end
        StStop: state_d = StStopWait;
        StStopWait: begin
          if (stop_ready) begin
            state_d = StDrain;
          end
        end
        StJobEnd: begin
          if (wr_sweep_job_ready) begin
            state_d = StIdle;
          end
        end
        default: state_d = StIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= StIdle;
      job_ready_q <= 1'b0;
      busy_q      <= 1'b0;
    end else begin
      state_q     <= state_d;
      job_ready_q <= (state_d == StIdle);
      if (job_take) begin
        busy_q <= 1'b1;
      end else if ((state_q == StJobEnd) && wr_sweep_job_ready) begin
        busy_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram set
  // ---------------------------------------------------------------------------
  logic acquire_q;
  logic drain_q;
  logic drained_q;
  logic set_index_q;
  logic saturated_q;
  logic drain_entry;

  assign drain_entry = (state_d == StDrain) && (state_q != StDrain) && !drained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acquire_q   <= 1'b0;
      drain_q     <= 1'b0;
      drained_q   <= 1'b0;
      set_used_q  <= 1'b0;
      set_index_q <= 1'b0;
      saturated_q <= 1'b0;
    end else begin
      acquire_q <= run_start && histogram_job;
      drain_q   <= drain_entry && hist_sweep_set_owned;
      if (job_take) begin
        drained_q   <= 1'b0;
        set_used_q  <= 1'b0;
        set_index_q <= 1'b0;
        saturated_q <= 1'b0;
      end else if (drain_entry) begin
        drained_q   <= 1'b1;
        set_used_q  <= hist_sweep_set_owned;
        set_index_q <= hist_sweep_set_owned && hist_sweep_set_index;
        saturated_q <= hist_sweep_set_owned && hist_sweep_saturated;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference map requests
  // ---------------------------------------------------------------------------
  logic                                     fetch_valid_q;
  logic                                     fetch_settle_q;
  fetch_req_t                               fetch_req_q;
  logic       [          PageCountBits-1:0] fetch_next_q;
  logic                                     fetch_offered;
  logic                                     fetch_taken;
  logic       [AxiAddrBits-1:RefStrideBits] fetch_upper_next_q;
  logic       [            RefStrideBits:0] fetch_lower_sum;
  logic       [            RefStrideBits:0] fetch_lower_sum_q;

  // The low half of the next map address is added a cycle ahead, so no request
  // is offered in the cycle after the address was loaded or advanced
  assign fetch_offered = fetch_valid_q && !fetch_settle_q;
  assign fetch_taken = fetch_offered && fetch_sweep_req_ready;

  // Next map address, with the upper bits incremented ahead of the carry
  assign fetch_lower_sum = {1'b0, fetch_req_q.addr[RefStrideBits-1:0]} + {1'b0, desc_q.ref_stride};

  always_ff @(posedge clk) begin
    fetch_lower_sum_q <= fetch_lower_sum;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_settle_q <= 1'b0;
    end else begin
      fetch_settle_q <= run_start || fetch_taken;
    end
  end

  // Withdrawn as the stop rises, because the fetch would start a load taken
  // in the stop cycle.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_next_q  <= '0;
    end else if (stop_now) begin
      fetch_valid_q <= 1'b0;
    end else if (run_start) begin
      fetch_valid_q <= desc_q.capture.classify;
      fetch_next_q  <= PageCountBits'(1);
    end else if (fetch_taken) begin
      fetch_valid_q <= (fetch_next_q != desc_q.page_count);
      fetch_next_q  <= fetch_next_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (run_start) begin
      fetch_req_q.buffer     <= 1'b0;
      fetch_req_q.addr       <= desc_q.ref_base;
      fetch_req_q.page_beats <= desc_q.page_beats;
      fetch_upper_next_q     <= desc_q.ref_base[AxiAddrBits-1:RefStrideBits] + 1'b1;
    end else if (fetch_taken) begin
      fetch_req_q.buffer <= !fetch_req_q.buffer;
      fetch_req_q.addr <= {
        fetch_lower_sum_q[RefStrideBits] ? fetch_upper_next_q
                                         : fetch_req_q.addr[AxiAddrBits-1:RefStrideBits],
        fetch_lower_sum_q[RefStrideBits-1:0]
      };
      if (fetch_lower_sum_q[RefStrideBits]) begin
        fetch_upper_next_q <= fetch_upper_next_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request generator and bisect stepper
  // ---------------------------------------------------------------------------
  logic                        page_credit;
  logic                        page_start;
  logic signed [LevelBits-1:0] level_offset;
  logic                        level_final;
  logic                        decide_pending;
  logic                        move_valid;
  logic signed [LevelBits-1:0] move_offset;
  logic                        bisect_page_end;
  logic                        bisect_found;
  logic signed [LevelBits-1:0] bisect_level;
  logic                        done_first_of_level;
  logic                        done_last_of_level;

  ryg_sweep_request #(
      .PageBlockBits(PageBlockBits)
  ) u_request (
      .clk                (clk),
      .rst_n              (rst_n),
      .run_start          (run_start),
      .run_stop           (stop_now),
      .target             (desc_q.target),
      .mode               (desc_q.mode),
      .order              (desc_q.order),
      .classify           (desc_q.capture.classify),
      .window             (desc_q.capture.window),
      .records            (desc_q.capture.read_records),
      .row                (desc_q.row),
      .row_stride         (desc_q.row_stride),
      .column             (desc_q.column),
      .start_offset       (desc_q.start_offset),
      .step               (desc_q.step),
      .page_beats         (desc_q.page_beats),
      .window_start       (desc_q.window_start),
      .level_select       (select_q),
      .polarity           (entry_q.polarity),
      .last_repeat        (last_repeat_q),
      .last_level         (last_level_q),
      .last_page          (last_page_q),
      .page_base          (page_base_q),
      .page_block_bytes   (page_block_bytes),
      .page_credit        (page_credit),
      .page_start         (page_start),
      .level_offset       (level_offset),
      .level_final        (level_final),
      .move_valid         (move_valid),
      .move_offset        (move_offset),
      .page_end           (bisect_page_end),
      .sweep_seq_req_valid(sweep_seq_req_valid),
      .sweep_seq_req      (sweep_seq_req),
      .seq_sweep_req_ready(seq_sweep_req_ready),
      .reads_sent         (reads_sent),
      .requests_done      (requests_done)
  );

  ryg_sweep_bisect u_bisect (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_load           (run_start),
      .bisect_job         (bisect_job),
      .step               (desc_q.step),
      .min_offset         (entry_q.min_offset),
      .max_offset         (entry_q.max_offset),
      .target_repeat      (target_repeat),
      .read_done          (dlt_sweep_read_done),
      .conducting         (dlt_sweep_conducting),
      .done_first_of_level(done_first_of_level),
      .done_last_of_level (done_last_of_level),
      .level_offset       (level_offset),
      .level_final        (level_final),
      .decide_pending     (decide_pending),
      .move_valid         (move_valid),
      .move_offset        (move_offset),
      .page_end           (bisect_page_end),
      .page_found         (bisect_found),
      .page_level         (bisect_level)
  );

  // ---------------------------------------------------------------------------
  // Completed pages
  // ---------------------------------------------------------------------------
  logic                             record_valid;
  page_record_t                     record;
  logic         [PageCountBits-1:0] pages_done;
  logic                             job_bisect_found;
  logic signed  [    LevelBits-1:0] job_bisect_level;

  ryg_sweep_page_track #(
      .PageBlockBits(PageBlockBits)
  ) u_track (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_load           (run_start),
      .bisect_job         (bisect_job),
      .window             (desc_q.capture.window),
      .row                (desc_q.row),
      .row_stride         (desc_q.row_stride),
      .last_repeat        (last_repeat_q),
      .last_level         (last_level_q),
      .slots_repeat       (slots_repeat),
      .page_base          (page_base_q),
      .page_block_bytes   (page_block_bytes),
      .read_done          (dlt_sweep_read_done),
      .done_first_of_level(done_first_of_level),
      .done_last_of_level (done_last_of_level),
      .bisect_page_end    (bisect_page_end),
      .bisect_found       (bisect_found),
      .bisect_level       (bisect_level),
      .page_done          (sweep_regs_page_done),
      .record_valid       (record_valid),
      .record             (record),
      .pages_done         (pages_done),
      .reads_done         (reads_done),
      .job_bisect_found   (job_bisect_found),
      .job_bisect_level   (job_bisect_level)
  );

  // ---------------------------------------------------------------------------
  // Page records to the writer
  // ---------------------------------------------------------------------------
  // A page takes a record slot when its first read is sent and frees it when
  // its record is taken, so a record never meets a full queue.
  logic                                  page_push_valid;
  // Record slots keep the queue from filling, the checker watches push_ready
  // verilator lint_off UNUSEDSIGNAL
  logic                                  page_push_ready;
  logic         [PageQueueCountBits-1:0] page_queue_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  page_pop_valid;
  logic                                  page_pop_ready;
  page_record_t                          page_pop_data;
  logic                                  page_flush;
  logic                                  page_valid_q;
  page_record_t                          page_q;
  logic         [      PageSlotBits-1:0] pages_open_q;
  logic                                  page_taken;

  assign page_push_valid = record_valid && desc_q.capture.read_records;
  assign page_flush = job_live && regs_engine_abort;
  assign page_pop_ready = !page_valid_q || wr_sweep_page_ready;
  assign page_taken = page_valid_q && wr_sweep_page_ready;

  ryg_fifo #(
      .Width($bits(page_record_t)),
      .Depth(PageQueueDepth)
  ) u_page_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (page_flush),
      .push_valid(page_push_valid),
      .push_ready(page_push_ready),
      .push_data (record),
      .pop_valid (page_pop_valid),
      .pop_ready (page_pop_ready),
      .pop_data  (page_pop_data),
      .count     (page_queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_valid_q <= 1'b0;
    end else if (page_pop_valid && page_pop_ready) begin
      page_valid_q <= 1'b1;
    end else if (page_taken) begin
      page_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (page_pop_valid && page_pop_ready) begin
      page_q <= page_pop_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pages_open_q <= '0;
    end else if (run_start) begin
      pages_open_q <= '0;
    end else if (desc_q.capture.read_records) begin
      if (page_start && !page_taken) begin
        pages_open_q <= pages_open_q + 1'b1;
      end else if (page_taken && !page_start) begin
        pages_open_q <= pages_open_q - 1'b1;
      end
    end
  end

  assign page_credit = !desc_q.capture.read_records || (pages_open_q != PageSlotBits'(PageSlots));
  assign track_idle = !dlt_sweep_read_done && !decide_pending && !record_valid &&
                      !page_pop_valid && !page_valid_q;

  // ---------------------------------------------------------------------------
  // LLR start
  // ---------------------------------------------------------------------------
  logic llr_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_start_q <= 1'b0;
    end else begin
      llr_start_q <= (state_d == StLlrStart) && (state_q != StLlrStart);
    end
  end

  // ---------------------------------------------------------------------------
  // Job end
  // ---------------------------------------------------------------------------
  logic     job_valid_q;
  job_end_t job_q;
  logic     job_end_entry;
  logic     job_ok;
  logic     ran_q;

  // The page counters keep the previous job's values until a run starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ran_q <= 1'b0;
    end else if (job_take) begin
      ran_q <= 1'b0;
    end else if (run_start) begin
      ran_q <= 1'b1;
    end
  end

  assign job_end_entry = (state_d == StJobEnd) && (state_q != StJobEnd);
  assign job_ok = (status_d == StatusOk);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
    end else if (job_end_entry) begin
      job_valid_q <= 1'b1;
    end else if (wr_sweep_job_ready) begin
      job_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_end_entry) begin
      job_q.job_id       <= desc_q.job_id;
      job_q.status       <= status_d;
      job_q.result_base  <= desc_q.result_base;
      job_q.write_record <= (status_d != StatusInvalid) && (status_d != StatusAborted);
      job_q.hist_dump    <= job_ok && desc_q.capture.hist_dump;
      job_q.llr          <= job_ok && desc_q.capture.llr && set_used_q;
      job_q.set_used     <= set_used_q;
      job_q.set_index    <= set_index_q;
      job_q.held         <= desc_q.capture.hold && set_used_q;
      job_q.saturated    <= saturated_q;
      job_q.pages_done   <= ran_q ? pages_done : '0;
      job_q.reads_done   <= ran_q ? reads_done : '0;
      job_q.bisect_found <= ran_q && job_bisect_found;
      job_q.bisect_level <= ran_q ? job_bisect_level : NoLevel;
    end
  end

  // ---------------------------------------------------------------------------
  // Flush after an abort
  // ---------------------------------------------------------------------------
  // A stop on its way to the sequencer, or in its flush cycle, gives the
  // abort's flush
  logic abort_flush;
  logic abort_flush_q;
  logic flush_cycle_q;

  assign abort_flush = regs_engine_abort && queue_sweep_job_live && !stop_now && !stop_q &&
                       !abort_flush_q && !flush_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_flush_q <= 1'b0;
      flush_cycle_q <= 1'b0;
    end else begin
      abort_flush_q <= abort_flush;
      flush_cycle_q <= sweep_seq_stop;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign sweep_queue_job_ready      = job_ready_q;
  assign sweep_queue_halt           = halt_q;
  assign sweep_seq_level_select     = select_q;
  assign sweep_unit_stop            = stop_q;
  assign sweep_seq_stop             = stop_q || abort_flush_q;
  assign sweep_hist_acquire         = acquire_q;
  assign sweep_hist_hold            = desc_q.capture.hold;
  assign sweep_hist_drain           = drain_q;
  assign sweep_fetch_req_valid      = fetch_offered;
  assign sweep_fetch_req            = fetch_req_q;
  assign sweep_llr_start            = llr_start_q;
  assign sweep_wr_page_valid        = page_valid_q;
  assign sweep_wr_page              = page_q;
  assign sweep_wr_job_valid         = job_valid_q;
  assign sweep_wr_job               = job_q;
  assign sweep_regs_busy            = busy_q;

  assign sweep_llr_req.set_index    = set_index_q;
  assign sweep_llr_req.start_level  = desc_q.start_offset;
  assign sweep_llr_req.step         = desc_q.step;
  assign sweep_llr_req.level_count  = desc_q.level_count;
  assign sweep_llr_req.order        = desc_q.order;
  assign sweep_llr_req.valley_width = desc_q.valley_width;
  assign sweep_llr_req.soft_step    = desc_q.soft_step;

endmodule
