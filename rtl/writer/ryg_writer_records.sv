// =============================================================================
// ryg_writer_records.sv
// Read and page record source of the result writer
// =============================================================================

module ryg_writer_records
  import ryg_pkg::*;
#(
    localparam int unsigned BurstBeatBits = $clog2(AxiBurstMax + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic stop,

    // Read records from the delta engine
    input  logic         dlt_wr_record_valid,
    output logic         wr_dlt_record_ready,
    input  read_record_t dlt_wr_record,

    // Page records from the sweep controller
    input  logic         sweep_wr_page_valid,
    output logic         wr_sweep_page_ready,
    input  page_record_t sweep_wr_page,

    // Bursts
    output logic                     burst_valid,
    input  logic                     burst_grant,
    output logic [  AxiAddrBits-1:0] burst_addr,
    output logic [BurstBeatBits-1:0] burst_beats,

    // Beats
    output logic                beat_valid,
    input  logic                beat_take,
    output logic [BeatBits-1:0] beat_data,

    output logic idle
);

  // ---------------------------------------------------------------------------
  // Sizes and layouts
  // ---------------------------------------------------------------------------
  localparam int unsigned RecordDepth = 2;
  localparam int unsigned RecordBeatBits = $clog2(ReadRecordBeats);
  localparam int unsigned OffsetBits = 20;
  localparam int unsigned RecordBytesLog = $clog2(ReadRecordBytes);
  localparam int unsigned FifoCountBits = $clog2(RecordDepth + 1);
  localparam int unsigned FieldBits = 32;

  typedef struct packed {
    logic [AxiAddrBits-1:0]      page_addr;
    logic                        window;
    logic [PageCountBits-1:0]    page_index;
    logic [ReadIndexBits-1:0]    read_index;
    logic signed [LevelBits-1:0] level;
    logic [RepeatIndexBits-1:0]  repeat_index;
    read_counts_t                counts;
  } read_entry_t;

  typedef enum logic [RecordBeatBits-1:0] {
    BeatHeader     = 3'd0,
    BeatConducting = 3'd1,
    BeatToggles    = 3'd2,
    BeatBinned     = 3'd3,
    BeatLast       = 3'd4,
    BeatAbove      = 3'd5,
    BeatOther      = 3'd6,
    BeatAboveOther = 3'd7
  } record_beat_e;

  typedef struct packed {
    logic [19:0]                 zero_high;
    logic [RepeatIndexBits-1:0]  repeat_index;
    logic signed [LevelBits-1:0] level;
    logic [2:0]                  zero_low;
    logic [ReadIndexBits-1:0]    read_index;
    logic [PageCountBits-1:0]    page_index;
  } read_header_t;

  typedef struct packed {
    logic [7:0]               zero_high;
    logic [RowBits-1:0]       row;
    logic [2:0]               zero_low;
    logic [ReadIndexBits-1:0] reads;
    logic [PageCountBits-1:0] page_index;
  } page_header_t;

  typedef struct packed {
    logic [54:0]                 zero;
    logic                        bisect_found;
    logic signed [LevelBits-1:0] bisect_level;
  } page_bisect_t;

  typedef enum logic [1:0] {
    RecordIdle,
    RecordSetup,
    RecordRun
  } record_state_e;

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------
  read_entry_t                      read_push;
  read_entry_t                      read_head;
  logic                             read_head_valid;
  logic                             read_pop;
  logic         [FifoCountBits-1:0] read_count;
  page_record_t                     page_head;
  logic                             page_head_valid;
  logic                             page_pop;
  logic         [FifoCountBits-1:0] page_count;

  assign read_push.page_addr    = dlt_wr_record.ctx.page_addr;
  assign read_push.window       = dlt_wr_record.ctx.window;
  assign read_push.page_index   = dlt_wr_record.ctx.page_index;
  assign read_push.read_index   = dlt_wr_record.ctx.read_index;
  assign read_push.level        = dlt_wr_record.ctx.level;
  assign read_push.repeat_index = dlt_wr_record.ctx.repeat_index;
  assign read_push.counts       = dlt_wr_record.counts;

  ryg_fifo #(
      .Width($bits(read_entry_t)),
      .Depth(RecordDepth)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(dlt_wr_record_valid),
      .push_ready(wr_dlt_record_ready),
      .push_data (read_push),
      .pop_valid (read_head_valid),
      .pop_ready (read_pop),
      .pop_data  (read_head),
      .count     (read_count)
  );

  ryg_fifo #(
      .Width($bits(page_record_t)),
      .Depth(RecordDepth)
  ) u_page_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(sweep_wr_page_valid),
      .push_ready(wr_sweep_page_ready),
      .push_data (sweep_wr_page),
      .pop_valid (page_head_valid),
      .pop_ready (page_pop),
      .pop_data  (page_head),
      .count     (page_count)
  );

  // ---------------------------------------------------------------------------
  // Record sequencing
  // ---------------------------------------------------------------------------
  record_state_e                      state_q;
  logic                               page_selected_q;
  logic          [RecordBeatBits-1:0] beat_q;
  logic          [    OffsetBits-1:0] read_offset;
  logic          [   AxiAddrBits-1:0] record_addr_q;
  logic                               record_carry_q;
  logic          [      OffsetBits:0] record_low_sum;
  logic          [   AxiAddrBits-1:0] record_read_addr;
  logic          [   AxiAddrBits-1:0] record_load_addr;
  logic                               cursor_load;
  logic                               cursor_idle;
  logic                               record_done;

  // Slot n of a page block follows the window and the page record
  always_comb begin
    read_offset = OffsetBits'({read_head.read_index, RecordBytesLog'(0)})
                + OffsetBits'(PageRecordBytes);
    if (read_head.window) begin
      read_offset = read_offset + OffsetBits'(WindowDumpBytes);
    end
  end

  // The offset is added to the low bits on the way in, and the carry reaches the
  // upper bits in the setup cycle, which keeps the 48-bit sum out of one cycle.
  assign record_low_sum = {1'b0, read_head.page_addr[OffsetBits-1:0]} + {1'b0, read_offset};
  assign record_read_addr = {
    read_head.page_addr[AxiAddrBits-1:OffsetBits], record_low_sum[OffsetBits-1:0]
  };
  assign record_load_addr = {
    record_addr_q[AxiAddrBits-1:OffsetBits] + (AxiAddrBits - OffsetBits)'(record_carry_q),
    record_addr_q[OffsetBits-1:0]
  };

  assign cursor_load = (state_q == RecordSetup) && !stop;
  assign record_done = (state_q == RecordRun) && beat_take
                     && (beat_q == RecordBeatBits'(ReadRecordBeats - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= RecordIdle;
      page_selected_q <= 1'b0;
      record_addr_q   <= '0;
      record_carry_q  <= 1'b0;
      beat_q          <= '0;
    end else if (stop) begin
      state_q <= RecordIdle;
    end else begin
      case (state_q)
        RecordIdle: begin
          if (read_head_valid) begin
            state_q         <= RecordSetup;
            page_selected_q <= 1'b0;
            record_addr_q   <= record_read_addr;
            record_carry_q  <= record_low_sum[OffsetBits];
          end else if (page_head_valid) begin
            state_q         <= RecordSetup;
            page_selected_q <= 1'b1;
            record_addr_q   <= page_head.page_addr;
            record_carry_q  <= 1'b0;
          end
        end
        RecordSetup: begin
          state_q <= RecordRun;
          beat_q  <= '0;
        end
        RecordRun: begin
          if (beat_take) begin
            beat_q <= beat_q + 1'b1;
          end
          if (record_done) begin
            state_q <= RecordIdle;
          end
        end
        default: begin
          state_q <= RecordIdle;
        end
      endcase
    end
  end

  // Drop every queued record while stopped
  assign read_pop = stop ? read_head_valid : (record_done && !page_selected_q);
  assign page_pop = stop ? page_head_valid : (record_done && page_selected_q);

  ryg_writer_cursor u_cursor (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (stop),
      .load       (cursor_load),
      .load_addr  (record_load_addr),
      .load_beats (BeatIndexBits'(ReadRecordBeats)),
      .burst_valid(burst_valid),
      .burst_grant(burst_grant),
      .burst_addr (burst_addr),
      .burst_beats(burst_beats),
      .idle       (cursor_idle)
  );

  // ---------------------------------------------------------------------------
  // Beat formatting
  // ---------------------------------------------------------------------------
  read_header_t read_header;
  page_header_t page_header;
  page_bisect_t page_bisect;
  logic [BeatBits-1:0] read_beat;
  logic [BeatBits-1:0] page_beat;

  function automatic logic [BeatBits-1:0] count_pair(input logic [CellCountBits-1:0] low,
                                                     input logic [CellCountBits-1:0] high);
    return {FieldBits'(high), FieldBits'(low)};
  endfunction

  always_comb begin
    read_header              = '0;
    read_header.page_index   = read_head.page_index;
    read_header.read_index   = read_head.read_index;
    read_header.level        = read_head.level;
    read_header.repeat_index = read_head.repeat_index;

    page_header              = '0;
    page_header.page_index   = page_head.page_index;
    page_header.reads        = page_head.reads;
    page_header.row          = page_head.row;

    page_bisect              = '0;
    page_bisect.bisect_level = page_head.bisect_level;
    page_bisect.bisect_found = page_head.bisect_found;
  end

  always_comb begin
    case (record_beat_e'(beat_q))
      BeatHeader: read_beat = read_header;
      BeatConducting:
      read_beat = count_pair(read_head.counts.conducting, read_head.counts.flip_backs);
      BeatToggles: read_beat = count_pair(read_head.counts.toggles, '0);
      BeatBinned: read_beat = count_pair(read_head.counts.binned_a, read_head.counts.binned_b);
      BeatLast: read_beat = count_pair(read_head.counts.last_a, read_head.counts.last_b);
      BeatAbove: read_beat = count_pair(read_head.counts.above_a, read_head.counts.above_b);
      BeatOther: read_beat = count_pair(read_head.counts.binned_other, read_head.counts.last_other);
      BeatAboveOther: read_beat = count_pair(read_head.counts.above_other, '0);
      default: read_beat = '0;
    endcase
  end

  always_comb begin
    if (record_beat_e'(beat_q) == BeatHeader) begin
      page_beat = page_header;
    end else if (record_beat_e'(beat_q) == BeatConducting) begin
      page_beat = page_bisect;
    end else begin
      page_beat = '0;
    end
  end

  assign beat_valid = (state_q == RecordRun);
  assign beat_data = page_selected_q ? page_beat : read_beat;

  assign idle = (state_q == RecordIdle) && !read_head_valid && !page_head_valid && cursor_idle;

  // ---------------------------------------------------------------------------
  // Context fields the records do not carry
  // ---------------------------------------------------------------------------
  logic unused_inputs;
  assign unused_inputs = ^{
    dlt_wr_record.ctx.order,
    dlt_wr_record.ctx.polarity,
    dlt_wr_record.ctx.first_of_page,
    dlt_wr_record.ctx.first_of_level,
    dlt_wr_record.ctx.last_of_level,
    dlt_wr_record.ctx.last_of_page,
    dlt_wr_record.ctx.classify,
    dlt_wr_record.ctx.records,
    dlt_wr_record.ctx.bisect,
    dlt_wr_record.ctx.window_start,
    dlt_wr_record.ctx.page_beats,
    read_count,
    page_count
  };

endmodule
