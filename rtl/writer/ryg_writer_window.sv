// =============================================================================
// ryg_writer_window.sv
// Window dump source of the result writer
// =============================================================================

module ryg_writer_window
  import ryg_pkg::*;
#(
    localparam int unsigned BurstBeatBits = $clog2(AxiBurstMax + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic stop,

    // Dump requests from the delta engine
    input  logic                   dlt_wr_window_valid,
    output logic                   wr_dlt_window_ready,
    input  logic                   dlt_wr_window_buffer,
    input  logic [AxiAddrBits-1:0] dlt_wr_window_addr,
    output logic                   wr_dlt_window_done,

    // Window buffer reads
    output logic                      wr_dlt_window_read_valid,
    output logic                      wr_dlt_window_read_buffer,
    output logic [WindowAddrBits-1:0] wr_dlt_window_read_addr,
    input  logic [WindowWordBits-1:0] dlt_wr_window_read_data,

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
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned RequestDepth = 2;
  localparam int unsigned Slots = 2;
  localparam int unsigned WordCountBits = WindowAddrBits + 1;
  localparam int unsigned WordBeatBits = $clog2(WindowWordBeats);
  localparam int unsigned InUseBits = 3;
  localparam int unsigned FifoCountBits = $clog2(RequestDepth + 1);

  typedef logic [WindowWordBeats-1:0][BeatBits-1:0] window_word_t;

  typedef struct packed {
    logic                   buffer;
    logic [AxiAddrBits-1:0] addr;
  } request_t;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  request_t                     request_push;
  request_t                     request_head;
  logic                         request_valid;
  logic                         request_pop;
  logic     [FifoCountBits-1:0] request_count;

  assign request_push.buffer = dlt_wr_window_buffer;
  assign request_push.addr   = dlt_wr_window_addr;

  ryg_fifo #(
      .Width($bits(request_t)),
      .Depth(RequestDepth)
  ) u_request_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(dlt_wr_window_valid),
      .push_ready(wr_dlt_window_ready),
      .push_data (request_push),
      .pop_valid (request_valid),
      .pop_ready (request_pop),
      .pop_data  (request_head),
      .count     (request_count)
  );

  // ---------------------------------------------------------------------------
  // Buffer reads
  // ---------------------------------------------------------------------------
  // The head request stays queued while its buffer is read, and leaves with
  // the done pulse. Beats of the dump may still be in the slots then.
  logic                      reading_q;
  logic                      active_q;
  logic [ WordCountBits-1:0] words_read_q;
  logic                      read_valid_q;
  logic                      read_buffer_q;
  logic [WindowAddrBits-1:0] read_addr_q;
  logic                      read_last_q;
  logic                      fetch_valid_s1_q;
  logic                      fetch_last_s1_q;
  logic                      fetch_valid_s2_q;
  logic                      fetch_last_s2_q;
  logic                      done_q;
  logic [         Slots-1:0] slot_full_q;
  logic [     InUseBits-1:0] words_in_use;
  logic                      dump_start;
  logic                      read_issue;
  logic                      reads_in_flight;
  logic                      done_read;
  logic                      done_drop;
  logic                      done_stopped;

  assign words_in_use = InUseBits'(read_valid_q) + InUseBits'(fetch_valid_s1_q)
                      + InUseBits'(fetch_valid_s2_q) + InUseBits'(slot_full_q[0])
                      + InUseBits'(slot_full_q[1]);

  assign reads_in_flight = read_valid_q || fetch_valid_s1_q || fetch_valid_s2_q;

  assign dump_start = !stop && !active_q && !reading_q && request_valid;

  assign read_issue = !stop && reading_q && (words_read_q != WordCountBits'(WindowBeats))
                    && (words_in_use < InUseBits'(Slots));

  // Done pulses: the last word captured, a stopped dump once its reads have
  // landed, or a request dropped unread. Drops never pulse in back-to-back
  // cycles, so every request gets a pulse of its own.
  assign done_read = fetch_valid_s2_q && fetch_last_s2_q;
  assign done_stopped = stop && reading_q && !reads_in_flight;
  assign done_drop = stop && !reading_q && request_valid && !done_q;
  assign request_pop = done_read || done_stopped || done_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q        <= 1'b0;
      words_read_q     <= '0;
      read_valid_q     <= 1'b0;
      read_buffer_q    <= 1'b0;
      read_addr_q      <= '0;
      read_last_q      <= 1'b0;
      fetch_valid_s1_q <= 1'b0;
      fetch_last_s1_q  <= 1'b0;
      fetch_valid_s2_q <= 1'b0;
      fetch_last_s2_q  <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      if (dump_start) begin
        reading_q     <= 1'b1;
        words_read_q  <= '0;
        read_buffer_q <= request_head.buffer;
      end else if (done_read || done_stopped) begin
        reading_q <= 1'b0;
      end

      read_valid_q <= read_issue;
      if (read_issue) begin
        read_addr_q  <= words_read_q[WindowAddrBits-1:0];
        read_last_q  <= (words_read_q == WordCountBits'(WindowBeats - 1));
        words_read_q <= words_read_q + 1'b1;
      end

      fetch_valid_s1_q <= read_valid_q;
      fetch_last_s1_q  <= read_valid_q && read_last_q;
      fetch_valid_s2_q <= fetch_valid_s1_q;
      fetch_last_s2_q  <= fetch_last_s1_q;

      done_q           <= request_pop;
    end
  end

  assign wr_dlt_window_read_valid  = read_valid_q;
  assign wr_dlt_window_read_buffer = read_buffer_q;
  assign wr_dlt_window_read_addr   = read_addr_q;
  assign wr_dlt_window_done        = done_q;

  // ---------------------------------------------------------------------------
  // Word slots
  // ---------------------------------------------------------------------------
  window_word_t                     slot_q        [Slots];
  logic                             slot_write_q;
  logic                             slot_read_q;
  logic         [ WordBeatBits-1:0] word_beat_q;
  logic         [BeatIndexBits-1:0] beats_taken_q;
  logic                             word_done;
  logic                             dump_done;

  assign word_done = beat_take && (word_beat_q == WordBeatBits'(WindowWordBeats - 1));
  assign dump_done = beat_take && (beats_taken_q == BeatIndexBits'(WindowDumpBeats - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      slot_full_q   <= '0;
      slot_write_q  <= 1'b0;
      slot_read_q   <= 1'b0;
      word_beat_q   <= '0;
      beats_taken_q <= '0;
    end else if (stop) begin
      active_q    <= 1'b0;
      slot_full_q <= '0;
    end else if (dump_start) begin
      active_q      <= 1'b1;
      slot_full_q   <= '0;
      slot_write_q  <= 1'b0;
      slot_read_q   <= 1'b0;
      word_beat_q   <= '0;
      beats_taken_q <= '0;
    end else begin
      if (fetch_valid_s2_q) begin
        slot_full_q[slot_write_q] <= 1'b1;
        slot_write_q              <= !slot_write_q;
      end
      if (beat_take) begin
        beats_taken_q <= beats_taken_q + 1'b1;
        word_beat_q   <= word_done ? '0 : word_beat_q + 1'b1;
      end
      if (word_done) begin
        slot_full_q[slot_read_q] <= 1'b0;
        slot_read_q              <= !slot_read_q;
      end
      if (dump_done) begin
        active_q <= 1'b0;
      end
    end
  end

  // Captured straight from the delta engine's registered read data
  always_ff @(posedge clk) begin
    if (fetch_valid_s2_q) begin
      slot_q[slot_write_q] <= window_word_t'(dlt_wr_window_read_data);
    end
  end

  assign beat_valid = active_q && slot_full_q[slot_read_q];

  always_comb begin
    beat_data = '0;
    for (int unsigned part = 0; part < WindowWordBeats; part++) begin
      if (word_beat_q == WordBeatBits'(part)) begin
        beat_data = slot_q[slot_read_q][part];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  logic cursor_idle;

  ryg_writer_cursor u_cursor (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (stop),
      .load       (dump_start),
      .load_addr  (request_head.addr),
      .load_beats (BeatIndexBits'(WindowDumpBeats)),
      .burst_valid(burst_valid),
      .burst_grant(burst_grant),
      .burst_addr (burst_addr),
      .burst_beats(burst_beats),
      .idle       (cursor_idle)
  );

  assign idle = !active_q && !reading_q && !request_valid && !reads_in_flight && cursor_idle;

  logic unused_count;
  assign unused_count = ^request_count;

endmodule
