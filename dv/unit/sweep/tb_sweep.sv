// =============================================================================
// tb_sweep.sv
// Unit testbench of the sweep controller
// =============================================================================

// Responder models keep their bookkeeping in blocking variables
// verilator lint_off BLKSEQ
module tb_sweep;
  import ryg_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int ClockHalf = 5;
  localparam int JobWatchdog = 400000;
  localparam int AbortLimit = 32;
  localparam int CellsMax = 163840;
  localparam int WindowBytes = 20480;
  localparam int RecordBytes = 64;
  localparam longint unsigned AddrMask = 64'hFFFF_FFFF_FFFF;

  typedef enum int {
    ErrNone,
    ErrTimeout,
    ErrRestoreStart,
    ErrRestoreEnd,
    ErrLength,
    ErrFetch,
    ErrFetchThenTimeout,
    ErrLengthThenAbort
  } error_kind_e;

  typedef enum int {
    AbortNone,
    AbortAtTake,
    AbortAfterTake,
    AbortAtStart,
    AbortAtRead,
    AbortAtEnd,
    AbortAtLlr
  } abort_kind_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and random numbers
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd(int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return (range == 0) ? 0 : rng_state % range;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              regs_engine_abort;
  logic                              queue_sweep_job_live;
  logic                              queue_sweep_job_valid;
  desc_t                             queue_sweep_job;
  logic                              sweep_queue_job_ready;
  logic                              sweep_queue_halt;
  logic                              sweep_seq_req_valid;
  seq_req_t                          sweep_seq_req;
  logic                              seq_sweep_req_ready;
  logic                              seq_sweep_idle;
  logic                              seq_sweep_timeout;
  logic                              seq_sweep_restore_timeout;
  logic         [LevelEntryBits-1:0] sweep_seq_level_select;
  level_entry_t                      seq_sweep_level_entry;
  logic                              sweep_unit_stop;
  logic                              sweep_seq_stop;
  logic                              dlt_sweep_read_done;
  logic         [ CellCountBits-1:0] dlt_sweep_conducting;
  logic                              dlt_sweep_length_error;
  logic                              dlt_sweep_idle;
  logic                              sweep_hist_acquire;
  logic                              sweep_hist_hold;
  logic                              hist_sweep_set_ready;
  logic                              hist_sweep_set_index;
  logic                              hist_sweep_set_owned;
  logic                              sweep_hist_drain;
  logic                              hist_sweep_update_idle;
  logic                              hist_sweep_saturated;
  logic                              sweep_fetch_req_valid;
  logic                              fetch_sweep_req_ready;
  fetch_req_t                        sweep_fetch_req;
  logic                              fetch_sweep_error;
  logic                              sweep_llr_start;
  llr_req_t                          sweep_llr_req;
  logic                              llr_sweep_done;
  logic                              sweep_wr_page_valid;
  logic                              wr_sweep_page_ready;
  page_record_t                      sweep_wr_page;
  logic                              sweep_wr_job_valid;
  logic                              wr_sweep_job_ready;
  job_end_t                          sweep_wr_job;
  logic                              sweep_regs_busy;
  logic                              sweep_regs_page_done;

  ryg_sweep_ctrl u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_engine_abort        (regs_engine_abort),
      .queue_sweep_job_valid    (queue_sweep_job_valid),
      .queue_sweep_job          (queue_sweep_job),
      .sweep_queue_job_ready    (sweep_queue_job_ready),
      .sweep_queue_halt         (sweep_queue_halt),
      .queue_sweep_job_live     (queue_sweep_job_live),
      .sweep_seq_req_valid      (sweep_seq_req_valid),
      .sweep_seq_req            (sweep_seq_req),
      .seq_sweep_req_ready      (seq_sweep_req_ready),
      .seq_sweep_idle           (seq_sweep_idle),
      .seq_sweep_timeout        (seq_sweep_timeout),
      .seq_sweep_restore_timeout(seq_sweep_restore_timeout),
      .sweep_seq_level_select   (sweep_seq_level_select),
      .seq_sweep_level_entry    (seq_sweep_level_entry),
      .sweep_unit_stop          (sweep_unit_stop),
      .sweep_seq_stop           (sweep_seq_stop),
      .dlt_sweep_read_done      (dlt_sweep_read_done),
      .dlt_sweep_conducting     (dlt_sweep_conducting),
      .dlt_sweep_length_error   (dlt_sweep_length_error),
      .dlt_sweep_idle           (dlt_sweep_idle),
      .sweep_hist_acquire       (sweep_hist_acquire),
      .sweep_hist_hold          (sweep_hist_hold),
      .hist_sweep_set_ready     (hist_sweep_set_ready),
      .hist_sweep_set_index     (hist_sweep_set_index),
      .hist_sweep_set_owned     (hist_sweep_set_owned),
      .sweep_hist_drain         (sweep_hist_drain),
      .hist_sweep_update_idle   (hist_sweep_update_idle),
      .hist_sweep_saturated     (hist_sweep_saturated),
      .sweep_fetch_req_valid    (sweep_fetch_req_valid),
      .fetch_sweep_req_ready    (fetch_sweep_req_ready),
      .sweep_fetch_req          (sweep_fetch_req),
      .fetch_sweep_error        (fetch_sweep_error),
      .sweep_llr_start          (sweep_llr_start),
      .sweep_llr_req            (sweep_llr_req),
      .llr_sweep_done           (llr_sweep_done),
      .sweep_wr_page_valid      (sweep_wr_page_valid),
      .wr_sweep_page_ready      (wr_sweep_page_ready),
      .sweep_wr_page            (sweep_wr_page),
      .sweep_wr_job_valid       (sweep_wr_job_valid),
      .wr_sweep_job_ready       (wr_sweep_job_ready),
      .sweep_wr_job             (sweep_wr_job),
      .sweep_regs_busy          (sweep_regs_busy),
      .sweep_regs_page_done     (sweep_regs_page_done)
  );

  // ---------------------------------------------------------------------------
  // Test configuration
  // ---------------------------------------------------------------------------
  desc_t        job_desc;
  level_entry_t level_table        [LevelEntries];
  int           cond_threshold     [           4];
  int           cond_slope;
  int           cond_gain;
  int           seq_delay_max;
  int           dlt_delay_max;
  int           stop_drain_cycles;
  int           page_ready_pct;
  int           fetch_ready_pct;
  int           job_ready_delay;
  int           hist_block_cycles;
  bit           hist_saturated_cfg;
  error_kind_e  error_kind;
  int           error_at;
  abort_kind_e  abort_kind;
  int           abort_at;
  int           abort_after_stop;
  bit           check_back_to_back;
  int           reset_after_reads;

  assign seq_sweep_level_entry = level_table[sweep_seq_level_select];

  // ---------------------------------------------------------------------------
  // Reference model of the job, written from the specification
  // ---------------------------------------------------------------------------
  seq_req_t     exp_reqs          [$];
  page_record_t exp_pages         [$];
  fetch_req_t   exp_fetch         [$];
  int           exp_page_end_reads[$];
  int           exp_total_reads;
  bit           model_first;
  int           model_previous;

  function automatic int level_base(cell_mode_e mode);
    case (mode)
      ModeSlc: return 0;
      ModeMlc: return 1;
      ModeTlc: return 4;
      default: return 11;
    endcase
  endfunction

  function automatic int mode_level_count(cell_mode_e mode);
    case (mode)
      ModeSlc: return 1;
      ModeMlc: return 3;
      ModeTlc: return 7;
      default: return 15;
    endcase
  endfunction

  function automatic int cond_of(int page, int offset, int repeat_index);
    int value;
    value = (offset - cond_threshold[page%4]) * cond_slope + repeat_index * cond_gain;
    if (value < 0) value = 0;
    if (value > CellsMax) value = CellsMax;
    return value;
  endfunction

  function automatic bit is_bisect(desc_t d);
    return d.order == OrderBisecting;
  endfunction

  function automatic longint unsigned page_block(desc_t d);
    longint unsigned slots;
    longint unsigned bytes;
    slots = is_bisect(d) ? 64'd9 : 64'(d.level_count);
    bytes = 0;
    if (d.capture.window) bytes += 64'(WindowBytes);
    if (d.capture.read_records) bytes += RecordBytes * (1 + slots * 64'(d.repeat_count));
    return bytes;
  endfunction

  // One expected read, appended in sweep order
  function automatic void expect_read(desc_t d, level_entry_t entry, int page, int offset,
                                      int repeat_index, int read_index, bit last_level,
                                      longint unsigned addr, int row);
    seq_req_t req;
    req                    = '0;
    req.op                 = SeqOpRead;
    req.target             = d.target;
    req.mode               = d.mode;
    req.level_entry        = LevelEntryBits'(level_base(d.mode) + int'(d.level_index));
    req.level              = 8'(offset);
    req.change_level       = model_first || (offset != model_previous);
    req.row                = 24'(row);
    req.column             = d.column;
    req.ctx.page_addr      = 48'(addr);
    req.ctx.page_index     = 16'(page);
    req.ctx.read_index     = 13'(read_index);
    req.ctx.level          = 8'(offset);
    req.ctx.repeat_index   = 4'(repeat_index);
    req.ctx.order          = d.order;
    req.ctx.polarity       = entry.polarity;
    req.ctx.first_of_page  = (read_index == 0);
    req.ctx.first_of_level = (repeat_index == 0);
    req.ctx.last_of_level  = (repeat_index == int'(d.repeat_count) - 1);
    req.ctx.last_of_page   = last_level && (repeat_index == int'(d.repeat_count) - 1);
    req.ctx.classify       = d.capture.classify;
    req.ctx.window         = d.capture.window;
    req.ctx.records        = d.capture.read_records;
    req.ctx.bisect         = is_bisect(d);
    req.ctx.window_start   = d.window_start;
    req.ctx.page_beats     = d.page_beats;
    exp_reqs.push_back(req);
    model_first    = 1'b0;
    model_previous = offset;
  endfunction

  function automatic void build_model(desc_t d);
    level_entry_t    entry;
    seq_req_t        job_req;
    page_record_t    record;
    fetch_req_t      fetch;
    longint unsigned addr;
    int              row;
    int              reads;
    int              offset;
    int              move;
    int              sum;
    int              next;
    bit              final_level;
    bit              reached;
    bit              found;
    int              found_level;
    int              repeat_count;
    int              level_count;
    int              window_bytes;

    exp_reqs.delete();
    exp_pages.delete();
    exp_fetch.delete();
    exp_page_end_reads.delete();
    exp_total_reads     = 0;

    entry               = level_table[level_base(d.mode)+int'(d.level_index)];
    repeat_count        = int'(d.repeat_count);
    level_count         = int'(d.level_count);
    window_bytes        = d.capture.window ? WindowBytes : 0;

    job_req             = '0;
    job_req.op          = SeqOpStart;
    job_req.target      = d.target;
    job_req.mode        = d.mode;
    job_req.level_entry = LevelEntryBits'(level_base(d.mode) + int'(d.level_index));
    job_req.row         = d.row;
    job_req.column      = d.column;
    exp_reqs.push_back(job_req);

    model_first    = 1'b1;
    model_previous = 0;
    for (int page = 0; page < int'(d.page_count); page++) begin
      addr = (64'(d.result_base) + 64'h1000 + 64'(page) * page_block(d)) & AddrMask;
      row = int'((longint'(d.row) + longint'(page) * longint'(d.row_stride)) & 64'hFF_FFFF);
      reads = 0;
      found = 1'b0;
      found_level = 0;
      if (!is_bisect(d)) begin
        for (int level = 0; level < level_count; level++) begin
          offset = (d.order == OrderAscending) ? int'(d.start_offset) + level * int'(d.step) :
                                                 int'(d.start_offset) - level * int'(d.step);
          for (int r = 0; r < repeat_count; r++) begin
            expect_read(d, entry, page, offset, r, reads, level == level_count - 1, addr, row);
            reads++;
          end
        end
      end else begin
        offset      = int'(d.start_offset);
        move        = int'(d.step);
        final_level = 1'b0;
        forever begin
          sum = 0;
          for (int r = 0; r < repeat_count; r++) begin
            expect_read(d, entry, page, offset, r, reads, final_level, addr, row);
            sum += cond_of(page, offset, r);
            reads++;
          end
          reached = (sum >= int'(d.bisect_target) * repeat_count);
          if (reached && (!found || offset < found_level)) begin
            found       = 1'b1;
            found_level = offset;
          end
          if (final_level) break;
          next = reached ? offset - move : offset + move;
          if (next < int'(entry.min_offset)) next = int'(entry.min_offset);
          if (next > int'(entry.max_offset)) next = int'(entry.max_offset);
          final_level = (move == 1);
          move        = move / 2;
          offset      = next;
        end
      end
      exp_total_reads += reads;
      exp_page_end_reads.push_back(exp_total_reads);
      record              = '0;
      record.page_addr    = 48'(addr + longint'(window_bytes));
      record.page_index   = 16'(page);
      record.row          = 24'(row);
      record.reads        = 13'(reads);
      record.bisect_found = found;
      record.bisect_level = found ? 8'(found_level) : 8'd0;
      exp_pages.push_back(record);
      if (d.capture.classify) begin
        fetch            = '0;
        fetch.buffer     = 1'(page % 2);
        fetch.addr       = 48'((64'(d.ref_base) + 64'(page) * 64'(d.ref_stride)) & AddrMask);
        fetch.page_beats = d.page_beats;
        exp_fetch.push_back(fetch);
      end
    end

    job_req.op = SeqOpEnd;
    exp_reqs.push_back(job_req);
  endfunction

  function automatic string req_text(seq_req_t r);
    return $sformatf(
        "op=%0d tgt=%0d mode=%0d ent=%0d lvl=%0d chg=%0b row=%h col=%h addr=%h pg=%0d rd=%0d ctxlvl=%0d rep=%0d ord=%0d pol=%0b fp=%0b fl=%0b ll=%0b lp=%0b cls=%0b win=%0b rec=%0b bis=%0b ws=%0d pb=%0d",
        r.op,
        r.target,
        r.mode,
        r.level_entry,
        r.level,
        r.change_level,
        r.row,
        r.column,
        r.ctx.page_addr,
        r.ctx.page_index,
        r.ctx.read_index,
        r.ctx.level,
        r.ctx.repeat_index,
        r.ctx.order,
        r.ctx.polarity,
        r.ctx.first_of_page,
        r.ctx.first_of_level,
        r.ctx.last_of_level,
        r.ctx.last_of_page,
        r.ctx.classify,
        r.ctx.window,
        r.ctx.records,
        r.ctx.bisect,
        r.ctx.window_start,
        r.ctx.page_beats
    );
  endfunction

  function automatic string page_text(page_record_t p);
    return $sformatf(
        "addr=%h page=%0d row=%h reads=%0d found=%0b level=%0d",
        p.page_addr,
        p.page_index,
        p.row,
        p.reads,
        p.bisect_found,
        int'(p.bisect_level)
    );
  endfunction

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  bit job_offer;
  int job_takes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_sweep_job_valid <= 1'b0;
    end else if (queue_sweep_job_valid && sweep_queue_job_ready) begin
      queue_sweep_job_valid <= 1'b0;
      job_takes++;
    end else if (job_offer && !queue_sweep_job_valid) begin
      queue_sweep_job_valid <= 1'b1;
      job_offer = 1'b0;
    end
  end

  // The job stays live for an abort from its offer until its job end is taken,
  // which stands in for the completion that the writer posts
  logic job_held_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_held_r <= 1'b0;
    end else if (sweep_wr_job_valid && wr_sweep_job_ready) begin
      job_held_r <= 1'b0;
    end else if (queue_sweep_job_valid) begin
      job_held_r <= 1'b1;
    end
  end

  assign queue_sweep_job_live = job_offer || queue_sweep_job_valid || job_held_r;

  assign queue_sweep_job = job_desc;

  // ---------------------------------------------------------------------------
  // Sequencer and delta engine responders
  // ---------------------------------------------------------------------------
  logic                          fetch_ready_r;
  logic                          fetch_error_r;
  logic                          seq_ready_r;
  int                            seq_timer;
  seq_req_t                      seq_current;
  bit                            seq_fail_pending;
  bit                            seq_fail_restore;
  int                            seq_reads;
  read_ctx_t                     dlt_queue             [$];
  bit                            dlt_active;
  read_ctx_t                     dlt_current;
  int                            dlt_timer;
  int                            dlt_tail;
  int                            dlt_pending;
  int                            dlt_dones;
  int                            dlt_reads_started;
  int                            fetch_taken_count;
  logic                          dlt_done_r;
  logic                          dlt_idle_r;
  logic                          update_idle_r;
  logic                          seq_fail_r;
  logic                          dlt_error_r;
  logic                          seq_timeout_r;
  logic                          seq_restore_timeout_r;
  logic      [CellCountBits-1:0] dlt_conducting_r;
  int                            update_timer;

  assign seq_sweep_req_ready       = seq_ready_r;
  assign seq_sweep_idle            = seq_ready_r && !seq_fail_r;
  assign seq_sweep_timeout         = seq_timeout_r;
  assign seq_sweep_restore_timeout = seq_restore_timeout_r;
  assign dlt_sweep_read_done       = dlt_done_r;
  assign dlt_sweep_conducting      = dlt_conducting_r;
  assign dlt_sweep_length_error    = dlt_error_r;
  assign dlt_sweep_idle            = dlt_idle_r;
  assign hist_sweep_update_idle    = update_idle_r;

  function automatic bit read_can_run(read_ctx_t ctx);
    if (ctx.classify && (fetch_taken_count <= int'(ctx.page_index))) return 1'b0;
    if (!ctx.bisect && !hist_sweep_set_ready) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ready_r <= 1'b0;
      seq_timer        = 0;
      seq_fail_pending = 1'b0;
      seq_timeout_r         <= 1'b0;
      seq_restore_timeout_r <= 1'b0;
      dlt_queue.delete();
      dlt_pending = 0;
      dlt_active  = 1'b0;
      dlt_timer   = 0;
      dlt_tail    = 0;
      dlt_done_r       <= 1'b0;
      dlt_error_r      <= 1'b0;
      dlt_conducting_r <= '0;
      dlt_idle_r       <= 1'b0;
      update_idle_r    <= 1'b0;
      seq_fail_r       <= 1'b0;
      update_timer = 0;
    end else begin
      seq_timeout_r         <= 1'b0;
      seq_restore_timeout_r <= 1'b0;
      dlt_done_r            <= 1'b0;
      dlt_error_r           <= 1'b0;
      if (update_timer > 0) update_timer--;

      // A second error one cycle after the first, before the stop lands
      if ((error_kind == ErrFetchThenTimeout) && fetch_error_r) seq_timeout_r <= 1'b1;

      if (sweep_unit_stop) begin
        // The sequencer is idle and the partial read dropped from the next cycle
        seq_ready_r <= 1'b1;
        seq_timer        = 0;
        seq_fail_pending = 1'b0;
        dlt_queue.delete();
        dlt_pending = 0;
        dlt_active  = 1'b0;
        dlt_tail    = stop_drain_cycles;
      end else begin
        // Sequencer
        if (!seq_ready_r && (seq_timer == 0) && !seq_fail_pending) begin
          seq_ready_r <= 1'b1;
        end else if (sweep_seq_req_valid && seq_ready_r) begin
          int delay;
          seq_current = sweep_seq_req;
          case (sweep_seq_req.op)
            SeqOpStart: delay = 1 + int'(rnd(seq_delay_max + 1));
            SeqOpEnd:   delay = 2 + int'(rnd(seq_delay_max + 1));
            default:    delay = check_back_to_back ? 0 : int'(rnd(seq_delay_max + 1));
          endcase
          if (sweep_seq_req.op == SeqOpRead) seq_reads++;
          if (((error_kind == ErrTimeout) && (sweep_seq_req.op == SeqOpRead) &&
               (seq_reads == error_at)) ||
              ((error_kind == ErrRestoreStart) && (sweep_seq_req.op == SeqOpStart)) ||
              ((error_kind == ErrRestoreEnd) && (sweep_seq_req.op == SeqOpEnd))) begin
            seq_fail_pending = 1'b1;
            seq_fail_restore = (error_kind != ErrTimeout);
            seq_ready_r <= 1'b0;
            seq_timer = 3;
          end else if (delay == 0) begin
            if (seq_current.op == SeqOpRead) begin
              dlt_queue.push_back(seq_current.ctx);
              dlt_pending++;
            end
          end else begin
            seq_ready_r <= 1'b0;
            seq_timer = delay;
          end
        end else if (seq_timer > 0) begin
          seq_timer--;
          if (seq_timer == 0) begin
            if (seq_fail_pending) begin
              if (seq_fail_restore) seq_restore_timeout_r <= 1'b1;
              else seq_timeout_r <= 1'b1;
            end else begin
              if (seq_current.op == SeqOpRead) begin
                dlt_queue.push_back(seq_current.ctx);
                dlt_pending++;
              end
              seq_ready_r <= 1'b1;
            end
          end
        end

        // Delta engine, one read at a time in order
        if (dlt_active) begin
          dlt_timer--;
          if (dlt_timer == 0) begin
            dlt_active = 1'b0;
            dlt_tail   = int'(rnd(3));
            if (((error_kind == ErrLength) || (error_kind == ErrLengthThenAbort)) &&
                (dlt_reads_started == error_at)) begin
              dlt_error_r <= 1'b1;
            end else begin
              dlt_done_r <= 1'b1;
              dlt_conducting_r <= CellCountBits'(cond_of(
                  int'(dlt_current.page_index),
                  int'(dlt_current.level),
                  int'(dlt_current.repeat_index)
              ));
              dlt_dones++;
              update_timer = 1 + int'(rnd(3));
            end
          end
        end else if ((dlt_pending > 0) && read_can_run(dlt_queue[0])) begin
          dlt_current = dlt_queue.pop_front();
          dlt_pending--;
          dlt_active = 1'b1;
          dlt_timer  = 1 + int'(rnd(dlt_delay_max + 1));
          dlt_reads_started++;
        end else if (dlt_tail > 0) begin
          dlt_tail--;
        end
      end

      // Levels seen by the controller follow the edge, as flops would
      dlt_idle_r    <= !dlt_active && (dlt_pending == 0) && (dlt_tail == 0);
      update_idle_r <= (update_timer == 0);
      seq_fail_r    <= seq_fail_pending;
    end
  end

  // ---------------------------------------------------------------------------
  // Histogram responder
  // ---------------------------------------------------------------------------
  bit   hist_waiting;
  int   hist_wait_timer;
  int   hist_clear_timer;
  bit   hist_next_index;
  logic hist_owned_r;
  logic hist_ready_r;
  logic hist_index_r;
  bit   hist_draining;

  assign hist_sweep_set_owned = hist_owned_r;
  assign hist_sweep_set_ready = hist_ready_r;
  assign hist_sweep_set_index = hist_index_r;
  assign hist_sweep_saturated = hist_owned_r && hist_saturated_cfg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_waiting     = 1'b0;
      hist_wait_timer  = 0;
      hist_clear_timer = 0;
      hist_next_index  = 1'b0;
      hist_draining    = 1'b0;
      hist_owned_r <= 1'b0;
      hist_ready_r <= 1'b0;
      hist_index_r <= 1'b0;
    end else begin
      if (sweep_hist_acquire) begin
        if (hist_owned_r || hist_waiting) $fatal(1, "acquire while a set is owned or awaited");
        hist_waiting    = 1'b1;
        hist_wait_timer = (hist_block_cycles > 0) ? hist_block_cycles : 1 + int'(rnd(4));
      end else if (sweep_unit_stop) begin
        hist_waiting     = 1'b0;
        hist_clear_timer = 0;
      end else if (hist_waiting) begin
        hist_wait_timer--;
        if (hist_wait_timer == 0) begin
          hist_waiting = 1'b0;
          hist_owned_r <= 1'b1;
          hist_index_r <= hist_next_index;
          hist_next_index  = !hist_next_index;
          hist_clear_timer = 2 + int'(rnd(4));
        end
      end else if (hist_clear_timer > 0) begin
        hist_clear_timer--;
        if (hist_clear_timer == 0) hist_ready_r <= 1'b1;
      end

      if (sweep_hist_drain) begin
        if (!hist_owned_r || hist_draining) $fatal(1, "drain without a set in FILL");
        hist_draining = 1'b1;
        hist_ready_r <= 1'b0;
      end

      // The writer releases the set with the job end
      if (sweep_wr_job_valid && wr_sweep_job_ready) begin
        hist_owned_r <= 1'b0;
        hist_ready_r <= 1'b0;
        hist_draining    = 1'b0;
        hist_clear_timer = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference fetch responder
  // ---------------------------------------------------------------------------
  int fetch_error_timer;
  int page_dones;

  assign fetch_sweep_req_ready = fetch_ready_r;
  assign fetch_sweep_error     = fetch_error_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ready_r <= 1'b0;
      fetch_error_r <= 1'b0;
      fetch_error_timer = 0;
    end else begin
      fetch_error_r <= 1'b0;
      if (sweep_fetch_req_valid && fetch_ready_r) begin
        if (fetch_taken_count >= exp_fetch.size()) $fatal(1, "unexpected fetch request");
        if (sweep_fetch_req != exp_fetch[fetch_taken_count]) begin
          $fatal(1, "fetch %0d: got buffer=%0d addr=%h beats=%0d, expected buffer=%0d addr=%h",
                 fetch_taken_count, sweep_fetch_req.buffer, sweep_fetch_req.addr,
                 sweep_fetch_req.page_beats, exp_fetch[fetch_taken_count].buffer,
                 exp_fetch[fetch_taken_count].addr);
        end
        fetch_taken_count++;
        if (((error_kind == ErrFetch) || (error_kind == ErrFetchThenTimeout)) &&
            (fetch_taken_count == error_at)) begin
          fetch_error_timer = 4;
        end
      end
      if (fetch_error_timer > 0) begin
        fetch_error_timer--;
        if (fetch_error_timer == 0) fetch_error_r <= 1'b1;
      end
      // A buffer is free once the page that used it is done
      fetch_ready_r <= (int'(rnd(100)) < fetch_ready_pct) && (fetch_taken_count < page_dones + 2);
    end
  end

  // ---------------------------------------------------------------------------
  // LLR responder
  // ---------------------------------------------------------------------------
  logic llr_done_r;
  int   llr_timer;

  assign llr_sweep_done = llr_done_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_done_r <= 1'b0;
      llr_timer = 0;
    end else begin
      llr_done_r <= 1'b0;
      if (sweep_llr_start) begin
        if ((sweep_llr_req.set_index != hist_index_r) ||
            (sweep_llr_req.start_level != job_desc.start_offset) ||
            (sweep_llr_req.step != job_desc.step) ||
            (sweep_llr_req.level_count != job_desc.level_count) ||
            (sweep_llr_req.order != job_desc.order) ||
            (sweep_llr_req.valley_width != job_desc.valley_width) ||
            (sweep_llr_req.soft_step != job_desc.soft_step)) begin
          $fatal(1, "LLR request fields differ from the descriptor");
        end
        if (!hist_draining) $fatal(1, "LLR started before the set was drained");
        llr_timer = 3 + int'(rnd(10));
      end else if (sweep_unit_stop) begin
        llr_timer = 0;
      end else if (llr_timer > 0) begin
        llr_timer--;
        if (llr_timer == 0) llr_done_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writer responder
  // ---------------------------------------------------------------------------
  logic page_ready_r;
  logic job_ready_r;
  int   job_wait;
  int   page_records;
  bit   aborted_seen;

  assign wr_sweep_page_ready = page_ready_r;
  assign wr_sweep_job_ready  = job_ready_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_ready_r <= 1'b0;
      job_ready_r  <= 1'b0;
      job_wait = 0;
    end else begin
      if (sweep_wr_page_valid && page_ready_r) begin
        if (page_records >= exp_pages.size()) $fatal(1, "unexpected page record");
        if (sweep_wr_page != exp_pages[page_records]) begin
          $fatal(1, "page record %0d: got %s, expected %s", page_records, page_text(sweep_wr_page),
                 page_text(exp_pages[page_records]));
        end
        page_records++;
      end
      page_ready_r <= aborted_seen || (int'(rnd(100)) < page_ready_pct);

      if (sweep_wr_job_valid && job_ready_r) begin
        job_ready_r <= 1'b0;
        job_wait = 0;
      end else if (sweep_wr_job_valid) begin
        if (job_wait >= job_ready_delay) job_ready_r <= 1'b1;
        job_wait++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort generator
  // ---------------------------------------------------------------------------
  // A further abort a set number of cycles after the first flush request
  logic late_abort_r;
  bit   late_abort_armed;
  int   late_abort_timer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_abort_r <= 1'b0;
      late_abort_timer = 0;
    end else begin
      late_abort_r <= 1'b0;
      if (late_abort_armed && sweep_seq_stop && (abort_after_stop > 0)) begin
        late_abort_armed = 1'b0;
        late_abort_timer = abort_after_stop;
      end
      if (late_abort_timer > 0) begin
        late_abort_timer--;
        if (late_abort_timer == 0) late_abort_r <= 1'b1;
      end
    end
  end

  logic abort_r;
  bit   abort_fired;
  int   abort_timer;
  int   abort_reads;

  assign regs_engine_abort = abort_r || late_abort_r ||
      ((abort_kind == AbortAtTake) && !abort_fired && queue_sweep_job_valid &&
       sweep_queue_job_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_r <= 1'b0;
      abort_timer = 0;
    end else begin
      abort_r <= 1'b0;
      if (regs_engine_abort) abort_fired <= 1'b1;
      if (!abort_fired && (abort_timer == 0)) begin
        case (abort_kind)
          AbortAfterTake: begin
            if (queue_sweep_job_valid && sweep_queue_job_ready) abort_timer = abort_at;
          end
          AbortAtStart: begin
            if (sweep_seq_req_valid && seq_sweep_req_ready && (sweep_seq_req.op == SeqOpStart))
              abort_timer = 1;
          end
          AbortAtRead: begin
            if (sweep_seq_req_valid && seq_sweep_req_ready && (sweep_seq_req.op == SeqOpRead)) begin
              abort_reads++;
              if (abort_reads == abort_at) abort_timer = 1;
            end
          end
          AbortAtEnd: begin
            if (sweep_seq_req_valid && seq_sweep_req_ready && (sweep_seq_req.op == SeqOpEnd))
              abort_timer = 1;
          end
          AbortAtLlr: begin
            if (sweep_llr_start) abort_timer = 2;
          end
          default: ;
        endcase
        if ((error_kind == ErrLengthThenAbort) && dlt_error_r) abort_timer = 3;
      end
      if (abort_timer > 0) begin
        abort_timer--;
        if (abort_timer == 0) abort_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int       sb_cycle;
  int       req_count;
  int       read_accepts;
  int       last_read_cycle;
  int       acquires;
  int       drains;
  int       stops;
  int       halts;
  int       llr_starts;
  bit       stopped;
  bit       job_end_seen;
  job_end_t job_end_got;
  bit       set_owned_at_end;
  int       abort_cycle;
  int       abort_latency;
  int       abort_latency_max;

  // Flush requests. The first abort or error of a job, and every abort of a
  // live job after that, asks for a flush request in the next cycle and a
  // flush cycle after it, unless a flush already requested is still due.
  int       flush_due_cycle;
  int       flush_expected      [$];
  int       flush_requests;
  bit       job_stop_seen;
  bit       stop_event;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_cycle = 0;
      flush_due_cycle = -8;
      flush_expected.delete();
    end else begin
      sb_cycle++;

      stop_event = (regs_engine_abort && queue_sweep_job_live) ||
          (!job_stop_seen && (seq_sweep_timeout || seq_sweep_restore_timeout ||
                              dlt_sweep_length_error || fetch_sweep_error));
      if (stop_event) begin
        job_stop_seen = 1'b1;
        if (sb_cycle > flush_due_cycle) begin
          flush_expected.push_back(sb_cycle + 1);
          flush_due_cycle = sb_cycle + 2;
        end
      end
      if (sweep_seq_stop) begin
        flush_requests++;
        if ((flush_expected.size() == 0) || (flush_expected[0] != sb_cycle)) begin
          $fatal(1, "flush request in cycle %0d, expected %s", sb_cycle,
                 (flush_expected.size() == 0) ? "none" : $sformatf("%0d", flush_expected[0]));
        end
        void'(flush_expected.pop_front());
      end

      if (sweep_seq_req_valid && seq_sweep_req_ready) begin
        if (stopped) $fatal(1, "sequencer request after the stop");
        if (req_count >= exp_reqs.size())
          $fatal(1, "unexpected request %s", req_text(sweep_seq_req));
        if (sweep_seq_req != exp_reqs[req_count]) begin
          $display("got      %s", req_text(sweep_seq_req));
          $display("expected %s", req_text(exp_reqs[req_count]));
          $fatal(1, "request %0d differs", req_count);
        end
        if (sweep_seq_req.op == SeqOpRead) begin
          if (check_back_to_back && (read_accepts > 0) && (sb_cycle != last_read_cycle + 1))
            $fatal(
                1,
                "read %0d presented %0d cycles after the previous one",
                read_accepts,
                sb_cycle - last_read_cycle
            );
          read_accepts++;
          last_read_cycle = sb_cycle;
        end
        req_count++;
      end

      if (sweep_hist_acquire) begin
        acquires++;
        if (sweep_hist_hold != job_desc.capture.hold) $fatal(1, "hold differs at acquire");
      end
      if (sweep_hist_drain) drains++;
      if (sweep_unit_stop) begin
        stops++;
        stopped = 1'b1;
      end
      if (sweep_queue_halt) halts++;
      if (sweep_llr_start) llr_starts++;
      if (sweep_regs_page_done) page_dones++;

      if (regs_engine_abort && sweep_regs_busy && (abort_cycle < 0)) abort_cycle = sb_cycle;
      if (regs_engine_abort && queue_sweep_job_valid && sweep_queue_job_ready) begin
        abort_cycle = sb_cycle;
      end
      if (regs_engine_abort) aborted_seen = 1'b1;
      if ((abort_cycle >= 0) && !sweep_regs_busy && (sb_cycle > abort_cycle)) begin
        abort_latency = sb_cycle - abort_cycle;
        if (abort_latency > AbortLimit)
          $fatal(1, "busy fell %0d cycles after the abort", abort_latency);
        if (abort_latency > abort_latency_max) abort_latency_max = abort_latency;
        abort_cycle = -1;
      end

      if (sweep_wr_job_valid && wr_sweep_job_ready) begin
        if (job_end_seen) $fatal(1, "second job end");
        job_end_seen     = 1'b1;
        job_end_got      = sweep_wr_job;
        set_owned_at_end = hist_owned_r;
      end
    end
  end

  // Reset in the middle of a job, every output quiet while it lasts
  task automatic reset_in_job(string name, desc_t d);
    int watchdog;

    job_desc = d;
    build_model(d);
    req_count         = 0;
    read_accepts      = 0;
    acquires          = 0;
    drains            = 0;
    stops             = 0;
    halts             = 0;
    llr_starts        = 0;
    page_dones        = 0;
    page_records      = 0;
    stopped           = 1'b0;
    job_end_seen      = 1'b0;
    abort_cycle       = -1;
    aborted_seen      = 1'b0;
    job_stop_seen     = 1'b0;
    flush_requests    = 0;
    late_abort_armed  = 1'b1;
    seq_reads         = 0;
    dlt_dones         = 0;
    dlt_reads_started = 0;
    fetch_taken_count = 0;

    @(posedge clk);
    job_offer = 1'b1;
    watchdog  = 0;
    while (read_accepts < reset_after_reads) begin
      @(posedge clk);
      watchdog++;
      if (watchdog > JobWatchdog) $fatal(1, "%s: reads never reached", name);
    end
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (sweep_queue_job_ready || sweep_queue_halt || sweep_seq_req_valid || sweep_unit_stop ||
          sweep_hist_acquire || sweep_hist_drain || sweep_fetch_req_valid || sweep_llr_start ||
          sweep_wr_page_valid || sweep_wr_job_valid || sweep_regs_busy || sweep_regs_page_done)
        $fatal(1, "%s: output active in reset", name);
    end
    rst_n <= 1'b1;
    if (job_end_seen) $fatal(1, "%s: job end of a job cut by reset", name);
    $display("ok %s", name);
  endtask

  // ---------------------------------------------------------------------------
  // Job cases, each with a copy of the responder settings
  // ---------------------------------------------------------------------------
  typedef struct {
    string        name;
    desc_t        desc;
    status_e      status;
    bit           halt;
    level_entry_t table_copy[LevelEntries];
    int           threshold[4];
    int           slope;
    int           gain;
    int           seq_delay;
    int           dlt_delay;
    int           stop_drain;
    int           page_pct;
    int           fetch_pct;
    int           job_delay;
    int           hist_block;
    bit           saturated;
    error_kind_e  error_kind;
    int           error_at;
    abort_kind_e  abort_kind;
    int           abort_at;
    int           late_abort;
    bit           back_to_back;
    int           reset_reads;
  } job_case_t;

  job_case_t cases[$];

  function automatic void add_case(string name, desc_t d, status_e status, bit halt = 1'b0);
    job_case_t c;
    c.name         = name;
    c.desc         = d;
    c.status       = status;
    c.halt         = halt;
    c.table_copy   = level_table;
    c.threshold    = cond_threshold;
    c.slope        = cond_slope;
    c.gain         = cond_gain;
    c.seq_delay    = seq_delay_max;
    c.dlt_delay    = dlt_delay_max;
    c.stop_drain   = stop_drain_cycles;
    c.page_pct     = page_ready_pct;
    c.fetch_pct    = fetch_ready_pct;
    c.job_delay    = job_ready_delay;
    c.hist_block   = hist_block_cycles;
    c.saturated    = hist_saturated_cfg;
    c.error_kind   = error_kind;
    c.error_at     = error_at;
    c.abort_kind   = abort_kind;
    c.abort_at     = abort_at;
    c.late_abort   = abort_after_stop;
    c.back_to_back = check_back_to_back;
    c.reset_reads  = reset_after_reads;
    cases.push_back(c);
  endfunction

  function automatic void apply_case(job_case_t c);
    level_table        = c.table_copy;
    cond_threshold     = c.threshold;
    cond_slope         = c.slope;
    cond_gain          = c.gain;
    seq_delay_max      = c.seq_delay;
    dlt_delay_max      = c.dlt_delay;
    stop_drain_cycles  = c.stop_drain;
    page_ready_pct     = c.page_pct;
    fetch_ready_pct    = c.fetch_pct;
    job_ready_delay    = c.job_delay;
    hist_block_cycles  = c.hist_block;
    hist_saturated_cfg = c.saturated;
    error_kind         = c.error_kind;
    error_at           = c.error_at;
    abort_kind         = c.abort_kind;
    abort_at           = c.abort_at;
    abort_after_stop   = c.late_abort;
    check_back_to_back = c.back_to_back;
    reset_after_reads  = c.reset_reads;
  endfunction

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  int jobs_run;

  function automatic void set_defaults();
    for (int i = 0; i < LevelEntries; i++) begin
      level_table[i]              = '0;
      level_table[i].change_start = 7'(i);
      level_table[i].read_start   = 7'(32 + i);
      level_table[i].polarity     = 1'(i % 2);
      level_table[i].min_offset   = -8'sd128;
      level_table[i].max_offset   = 8'sd127;
    end
    cond_threshold[0]  = 0;
    cond_threshold[1]  = 20;
    cond_threshold[2]  = -30;
    cond_threshold[3]  = 55;
    cond_slope         = 100;
    cond_gain          = 7;
    seq_delay_max      = 4;
    dlt_delay_max      = 6;
    stop_drain_cycles  = 2;
    page_ready_pct     = 70;
    fetch_ready_pct    = 70;
    job_ready_delay    = 0;
    hist_block_cycles  = 0;
    hist_saturated_cfg = 1'b0;
    error_kind         = ErrNone;
    error_at           = 0;
    abort_kind         = AbortNone;
    abort_at           = 0;
    abort_after_stop   = 0;
    check_back_to_back = 1'b0;
    reset_after_reads  = 0;
  endfunction

  function automatic desc_t base_desc();
    desc_t d;
    d                      = '0;
    d.job_id               = 16'h1000 + 16'(cases.size());
    d.target               = 2'd1;
    d.mode                 = ModeSlc;
    d.level_index          = 4'd0;
    d.order                = OrderAscending;
    d.capture.read_records = 1'b1;
    d.row                  = 24'h01_2345;
    d.start_offset         = -8'sd20;
    d.column               = 16'h0420;
    d.page_count           = 16'd2;
    d.row_stride           = 24'h00_0101;
    d.step                 = 8'd5;
    d.page_beats           = 12'd2304;
    d.level_count          = 9'd8;
    d.repeat_count         = 5'd2;
    d.valley_width         = 2'd1;
    d.window_start         = 12'd100;
    d.soft_step            = 8'd4;
    d.bisect_target        = 18'd1500;
    d.result_base          = 48'h0123_4567_8000;
    d.ref_base             = 48'h0000_8000_0000;
    d.ref_stride           = 32'h0000_2800;
    return d;
  endfunction

  // Pages whose last read is among the first reads completed
  function automatic int pages_after(int reads);
    int pages;
    pages = 0;
    foreach (exp_page_end_reads[i]) if (exp_page_end_reads[i] <= reads) pages++;
    return pages;
  endfunction

  task automatic run_job(string name, desc_t d, status_e exp_status, bit exp_halt = 1'b0);
    int                watchdog;
    int                exp_pages_done;
    bit                exp_found;
    logic signed [7:0] exp_level;
    bit                histogram;
    bit                exp_used;

    jobs_run++;
    job_desc = d;
    build_model(d);

    req_count         = 0;
    read_accepts      = 0;
    acquires          = 0;
    drains            = 0;
    stops             = 0;
    halts             = 0;
    llr_starts        = 0;
    page_dones        = 0;
    page_records      = 0;
    stopped           = 1'b0;
    job_end_seen      = 1'b0;
    abort_cycle       = -1;
    abort_fired       = 1'b0;
    abort_reads       = 0;
    aborted_seen      = 1'b0;
    job_stop_seen     = 1'b0;
    flush_requests    = 0;
    late_abort_armed  = 1'b1;
    seq_reads         = 0;
    dlt_dones         = 0;
    dlt_reads_started = 0;
    fetch_taken_count = 0;

    @(posedge clk);
    job_offer = 1'b1;
    watchdog  = 0;
    while (!job_end_seen) begin
      @(posedge clk);
      watchdog++;
      if (watchdog > JobWatchdog) $fatal(1, "%s: no job end after %0d cycles", name, watchdog);
    end
    repeat (3) @(posedge clk);

    // Controller back to idle
    if (sweep_regs_busy || !sweep_queue_job_ready) $fatal(1, "%s: not idle after the job", name);
    if (job_end_got.job_id != d.job_id) $fatal(1, "%s: job_id", name);
    if (job_end_got.status != exp_status) begin
      $fatal(1, "%s: status %0d, expected %0d", name, job_end_got.status, exp_status);
    end
    if (job_end_got.result_base != d.result_base) $fatal(1, "%s: result_base", name);
    if (halts != int'(exp_halt)) $fatal(1, "%s: %0d halt pulses", name, halts);
    if (flush_expected.size() != 0) begin
      $fatal(1, "%s: no flush request in cycle %0d", name, flush_expected[0]);
    end

    histogram = !is_bisect(d);

    if (exp_status == StatusInvalid) begin
      if ((req_count != 0) || (acquires != 0) || (fetch_taken_count != 0) || (stops != 0) ||
          (llr_starts != 0) || (drains != 0) || (page_records != 0) || (page_dones != 0))
        $fatal(1, "%s: activity for an invalid descriptor", name);
      if ((job_end_got.pages_done != 0) || (job_end_got.reads_done != 0) ||
          job_end_got.write_record || job_end_got.hist_dump || job_end_got.llr ||
          job_end_got.set_used || job_end_got.set_index || job_end_got.held ||
          job_end_got.bisect_found ||
          (job_end_got.bisect_level != 0))
        $fatal(1, "%s: job end fields of an invalid descriptor", name);
    end else if (exp_status == StatusOk) begin
      if (req_count != exp_reqs.size())
        $fatal(1, "%s: %0d of %0d requests", name, req_count, exp_reqs.size());
      if (page_records != (d.capture.read_records ? exp_pages.size() : 0))
        $fatal(1, "%s: %0d page records", name, page_records);
      if (page_dones != int'(d.page_count)) $fatal(1, "%s: %0d page pulses", name, page_dones);
      if (fetch_taken_count != exp_fetch.size())
        $fatal(1, "%s: %0d fetches", name, fetch_taken_count);
      if ((acquires != int'(histogram)) || (drains != int'(histogram)))
        $fatal(1, "%s: %0d acquires, %0d drains", name, acquires, drains);
      if (llr_starts != int'(d.capture.llr)) $fatal(1, "%s: %0d LLR starts", name, llr_starts);
      if (stops != 0) $fatal(1, "%s: stop without an error", name);
      exp_found = exp_pages[exp_pages.size()-1].bisect_found;
      exp_level = exp_pages[exp_pages.size()-1].bisect_level;
      if (!job_end_got.write_record || (job_end_got.hist_dump != d.capture.hist_dump) ||
          (job_end_got.llr != d.capture.llr) || (job_end_got.set_used != histogram) ||
          (job_end_got.set_index != (histogram && hist_index_r)) ||
          (job_end_got.held != (d.capture.hold && histogram)) ||
          (job_end_got.saturated != (histogram && hist_saturated_cfg)) ||
          (job_end_got.pages_done != d.page_count) ||
          (job_end_got.reads_done != 32'(exp_total_reads)) ||
          (job_end_got.bisect_found != exp_found) || (job_end_got.bisect_level != exp_level))
        $fatal(1, "%s: job end fields", name);
    end else begin
      // Error or abort: a prefix of the sweep, then one stop
      if (stops != 1) $fatal(1, "%s: %0d stop pulses", name, stops);
      exp_pages_done = pages_after(dlt_dones);
      if (job_end_got.reads_done != 32'(dlt_dones))
        $fatal(1, "%s: reads_done %0d of %0d", name, job_end_got.reads_done, dlt_dones);
      if (job_end_got.pages_done != 16'(exp_pages_done)) $fatal(1, "%s: pages_done", name);
      if (page_dones != exp_pages_done) $fatal(1, "%s: page pulses", name);
      if (exp_status == StatusAborted) begin
        if (page_records > (d.capture.read_records ? exp_pages_done : 0))
          $fatal(1, "%s: page records after an abort", name);
      end else if (page_records != (d.capture.read_records ? exp_pages_done : 0)) begin
        $fatal(1, "%s: %0d page records for %0d pages", name, page_records, exp_pages_done);
      end
      exp_used  = set_owned_at_end;
      exp_found = (exp_pages_done > 0) ? exp_pages[exp_pages_done-1].bisect_found : 1'b0;
      exp_level = (exp_pages_done > 0) ? exp_pages[exp_pages_done-1].bisect_level : 8'sd0;
      if ((job_end_got.write_record != (exp_status != StatusAborted)) ||
          job_end_got.hist_dump || job_end_got.llr || (job_end_got.set_used != exp_used) ||
          (job_end_got.set_index != (exp_used && hist_index_r)) ||
          (job_end_got.held != (d.capture.hold && exp_used)) ||
          (drains != int'(exp_used)) || (job_end_got.bisect_found != exp_found) ||
          (job_end_got.bisect_level != exp_level))
        $fatal(1, "%s: job end fields after an error", name);
    end
    $display("ok %s: status=%0d reads=%0d pages=%0d flushes=%0d", name, job_end_got.status,
             job_end_got.reads_done, job_end_got.pages_done, flush_requests);
  endtask

  `include "tb_sweep_tests.svh"

  initial begin
    set_defaults();
    abort_fired       = 1'b1;
    rng_state         = 32'h1234_5678;
    job_offer         = 1'b0;
    jobs_run          = 0;
    abort_latency_max = 0;
    rst_n             = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    test_orders();
    test_level_select();
    test_bisect();
    test_capture();
    test_invalid();
    test_errors();
    test_aborts();
    test_reset();
    test_random();
    test_abort_meetings();
    set_defaults();

    foreach (cases[i]) begin
      apply_case(cases[i]);
      if (reset_after_reads > 0) begin
        reset_in_job(cases[i].name, cases[i].desc);
      end else begin
        run_job(cases[i].name, cases[i].desc, cases[i].status, cases[i].halt);
      end
      set_defaults();
    end

    $display("longest abort to idle: %0d cycles", abort_latency_max);
    $display("PASS sweep");
    $finish;
  end

endmodule
