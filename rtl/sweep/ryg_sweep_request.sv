// =============================================================================
// ryg_sweep_request.sv
// Sequencer request generator in sweep order
// =============================================================================

module ryg_sweep_request
  import ryg_pkg::*;
#(
    parameter int unsigned PageBlockBits = 20
) (
    input logic clk,
    input logic rst_n,

    input logic run_start,
    input logic run_stop,

    // Job constants
    input logic        [     TargetBits-1:0] target,
    input cell_mode_e                        mode,
    input order_e                            order,
    input logic                              classify,
    input logic                              window,
    input logic                              records,
    input logic        [        RowBits-1:0] row,
    input logic        [        RowBits-1:0] row_stride,
    input logic        [     ColumnBits-1:0] column,
    input logic signed [      LevelBits-1:0] start_offset,
    input logic        [      LevelBits-1:0] step,
    input logic        [  BeatIndexBits-1:0] page_beats,
    input logic        [  BeatIndexBits-1:0] window_start,
    input logic        [ LevelEntryBits-1:0] level_select,
    input logic                              polarity,
    input logic        [RepeatIndexBits-1:0] last_repeat,
    input logic        [      LevelBits-1:0] last_level,
    input logic        [  PageCountBits-1:0] last_page,
    input logic        [    AxiAddrBits-1:0] page_base,
    input logic        [  PageBlockBits-1:0] page_block_bytes,

    // Pacing
    input  logic page_credit,
    output logic page_start,

    // Bisect stepper
    output logic signed [LevelBits-1:0] level_offset,
    input  logic                        level_final,
    input  logic                        move_valid,
    input  logic signed [LevelBits-1:0] move_offset,
    input  logic                        page_end,

    // Sequencer
    output logic     sweep_seq_req_valid,
    output seq_req_t sweep_seq_req,
    input  logic     seq_sweep_req_ready,

    output logic [31:0] reads_sent,
    output logic        requests_done
);

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseStart,
    PhaseRead,
    PhaseWait,
    PhaseEnd,
    PhaseDone
  } request_phase_e;

  request_phase_e                               phase_q;
  logic                                         req_valid_q;
  seq_req_t                                     req_q;

  // Position of the next read
  logic           [          PageCountBits-1:0] page_q;
  logic           [              LevelBits-1:0] level_q;
  logic           [        RepeatIndexBits-1:0] repeat_q;
  logic           [          ReadIndexBits-1:0] read_q;
  logic signed    [              LevelBits-1:0] offset_q;
  logic           [                RowBits-1:0] row_q;
  logic           [            AxiAddrBits-1:0] addr_q;
  logic           [AxiAddrBits-1:PageBlockBits] addr_upper_next_q;
  logic           [            PageBlockBits:0] addr_lower_sum;
  logic           [            AxiAddrBits-1:0] addr_next;
  logic signed    [              LevelBits-1:0] previous_offset_q;
  logic                                         first_read_q;
  logic           [                       31:0] reads_sent_q;

  logic                                         bisect;
  logic                                         load_free;
  logic                                         req_taken;
  logic                                         first_of_page;
  logic                                         last_of_level;
  logic                                         last_level_reached;
  logic                                         last_of_page;
  logic                                         last_page_reached;
  logic                                         load_start;
  logic                                         load_read;
  logic                                         load_end;

  assign bisect = (order == OrderBisecting);
  assign load_free = !req_valid_q || seq_sweep_req_ready;
  assign req_taken = req_valid_q && seq_sweep_req_ready;

  assign first_of_page = (read_q == '0);
  assign last_of_level = (repeat_q == last_repeat);
  assign last_level_reached = bisect ? level_final : (level_q == last_level);
  assign last_of_page = last_of_level && last_level_reached;
  assign last_page_reached = (page_q == last_page);

  assign load_start = (phase_q == PhaseStart) && load_free;
  assign load_read = (phase_q == PhaseRead) && load_free && (page_credit || !first_of_page);
  assign load_end = (phase_q == PhaseEnd) && load_free;

  // ---------------------------------------------------------------------------
  // Request contents
  // ---------------------------------------------------------------------------
  seq_req_t job_req;
  seq_req_t read_req;

  always_comb begin
    job_req                     = '0;
    job_req.op                  = SeqOpStart;
    job_req.target              = target;
    job_req.mode                = mode;
    job_req.level_entry         = level_select;
    job_req.row                 = row;
    job_req.column              = column;

    read_req                    = job_req;
    read_req.op                 = SeqOpRead;
    read_req.level              = offset_q;
    read_req.change_level       = first_read_q || (offset_q != previous_offset_q);
    read_req.row                = row_q;

    read_req.ctx.page_addr      = addr_q;
    read_req.ctx.page_index     = page_q;
    read_req.ctx.read_index     = read_q;
    read_req.ctx.level          = offset_q;
    read_req.ctx.repeat_index   = repeat_q;
    read_req.ctx.order          = order;
    read_req.ctx.polarity       = polarity;
    read_req.ctx.first_of_page  = first_of_page;
    read_req.ctx.first_of_level = (repeat_q == '0);
    read_req.ctx.last_of_level  = last_of_level;
    read_req.ctx.last_of_page   = last_of_page;
    read_req.ctx.classify       = classify;
    read_req.ctx.window         = window;
    read_req.ctx.records        = records;
    read_req.ctx.bisect         = bisect;
    read_req.ctx.window_start   = window_start;
    read_req.ctx.page_beats     = page_beats;
  end

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  // A stop withdraws the request in the cycle sweep_unit_stop rises, so the
  // sequencer never sees a request while it is stopping.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (run_stop) begin
      req_valid_q <= 1'b0;
    end else if (load_start || load_read || load_end) begin
      req_valid_q <= 1'b1;
    end else if (req_taken) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      req_q <= job_req;
    end else if (load_read) begin
      req_q <= read_req;
    end else if (load_end) begin
      req_q    <= job_req;
      req_q.op <= SeqOpEnd;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep position
  // ---------------------------------------------------------------------------
  logic in_wait;
  logic next_repeat;
  logic next_level;
  logic level_wait;
  logic next_page;
  logic run_end;

  assign in_wait = (phase_q == PhaseWait);
  assign next_repeat = load_read && !last_of_level;
  assign level_wait = load_read && last_of_level && bisect;
  assign next_level = load_read && last_of_level && !bisect && !last_level_reached;
  assign next_page   = (load_read && last_of_page && !bisect && !last_page_reached) ||
                       (in_wait && page_end && !last_page_reached);
  assign run_end     = (load_read && last_of_page && !bisect && last_page_reached) ||
                       (in_wait && page_end && last_page_reached);

  // Next page block, with the upper bits incremented ahead of the carry
  assign addr_lower_sum = {1'b0, addr_q[PageBlockBits-1:0]} + {1'b0, page_block_bytes};
  assign addr_next = {
    addr_lower_sum[PageBlockBits] ? addr_upper_next_q : addr_q[AxiAddrBits-1:PageBlockBits],
    addr_lower_sum[PageBlockBits-1:0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_q   <= '0;
      level_q  <= '0;
      repeat_q <= '0;
      read_q   <= '0;
      offset_q <= '0;
      row_q    <= '0;
      addr_q   <= '0;
      addr_upper_next_q <= '0;
    end else if (run_start) begin
      page_q   <= '0;
      level_q  <= '0;
      repeat_q <= '0;
      read_q   <= '0;
      offset_q <= start_offset;
      row_q    <= row;
      addr_q   <= page_base;
      addr_upper_next_q <= page_base[AxiAddrBits-1:PageBlockBits] + 1'b1;
    end else if (next_page) begin
      page_q   <= page_q + 1'b1;
      level_q  <= '0;
      repeat_q <= '0;
      read_q   <= '0;
      offset_q <= start_offset;
      row_q    <= row_q + row_stride;
      addr_q   <= addr_next;
      if (addr_lower_sum[PageBlockBits]) begin
        addr_upper_next_q <= addr_upper_next_q + 1'b1;
      end
    end else if (next_level) begin
      level_q  <= level_q + 1'b1;
      repeat_q <= '0;
      read_q   <= read_q + 1'b1;
      offset_q <= (order == OrderDescending) ? offset_q - signed'(step) : offset_q + signed'(step);
    end else if (next_repeat) begin
      repeat_q <= repeat_q + 1'b1;
      read_q   <= read_q + 1'b1;
    end else if (level_wait) begin
      repeat_q <= '0;
      read_q   <= read_q + 1'b1;
    end else if (in_wait && move_valid) begin
      offset_q <= move_offset;
    end
  end

  // change_level compares with the previous read of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_offset_q <= '0;
      first_read_q      <= 1'b0;
      reads_sent_q      <= '0;
    end else if (run_start) begin
      previous_offset_q <= start_offset;
      first_read_q      <= 1'b1;
      reads_sent_q      <= '0;
    end else if (load_read) begin
      previous_offset_q <= offset_q;
      first_read_q      <= 1'b0;
      reads_sent_q      <= reads_sent_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
    end else if (run_stop) begin
      phase_q <= PhaseIdle;
    end else if (run_start) begin
      phase_q <= PhaseStart;
    end else begin
      case (phase_q)
        PhaseStart: begin
          if (load_start) begin
            phase_q <= PhaseRead;
          end
        end
        PhaseRead: begin
          if (level_wait) begin
            phase_q <= PhaseWait;
          end else if (run_end) begin
            phase_q <= PhaseEnd;
          end
        end
        PhaseWait: begin
          if (move_valid || next_page) begin
            phase_q <= PhaseRead;
          end else if (run_end) begin
            phase_q <= PhaseEnd;
          end
        end
        PhaseEnd: begin
          if (load_end) begin
            phase_q <= PhaseDone;
          end
        end
        PhaseIdle, PhaseDone: ;
        default: phase_q <= PhaseIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign sweep_seq_req_valid = req_valid_q;
  assign sweep_seq_req       = req_q;
  assign level_offset        = offset_q;
  assign page_start          = load_read && first_of_page;
  assign reads_sent          = reads_sent_q;
  assign requests_done       = (phase_q == PhaseDone) && !req_valid_q;

endmodule
