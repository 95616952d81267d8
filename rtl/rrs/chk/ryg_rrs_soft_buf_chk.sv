// =============================================================================
// ryg_rrs_soft_buf_chk.sv
// Port, latency and RAM checks of the soft buffers
// =============================================================================

module ryg_rrs_soft_buf_chk
  import ryg_pkg::BeatBits;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                           data_soft_start_valid,
    input rrs_soft_start_t                data_soft_start,
    input logic                           data_soft_beat_valid,
    input logic            [BeatBits-1:0] data_soft_beat,
    input logic                           cmd_data_flush,
    input logic                           soft_data_state_valid,

    // RAM ports and write slot
    input logic [ BufferCount-1:0]                   ram_read,
    input logic [ BufferCount-1:0]                   ram_write,
    input logic [ BufferCount-1:0][SoftAddrBits-1:0] ram_addr,
    input logic [SoftWordBits-1:0]                   slot_mask,
    input logic                                      slot_push,
    input logic                                      slot_valid_q,
    input logic                                      slot_drop,
    input logic                                      slot_buffer
);

  // Cycles from the last beat of an operation to the first beat of the next
  // one on the same buffer, so that the last word is written before it is read
  localparam int unsigned SameBufferGap = SoftLatency;
  localparam int unsigned GapBits = 4;

  if (SoftLatency != 4) begin : g_latency
    $error("The soft buffer pipeline gives a latency of exactly four cycles");
  end

  // ---------------------------------------------------------------------------
  // Operation tracking from the ports
  // ---------------------------------------------------------------------------
  logic                                           op_active_q;
  rrs_soft_op_e                                   op_kind_q;
  logic                                           op_buffer_q;
  logic         [ CwBeatBits-1:0]                 op_beats_q;
  logic         [ CwBeatBits-1:0]                 op_count_q;
  logic         [BufferCount-1:0][CwBeatBits-1:0] passed_q;
  logic         [BufferCount-1:0][CwBeatBits-1:0] length_q;
  logic         [BufferCount-1:0][ SoftWords-1:0] read_done_q;
  logic         [BufferCount-1:0][ SoftWords-1:0] write_done_q;
  logic         [BufferCount-1:0][   GapBits-1:0] gap_q;

  rrs_soft_op_e                                   cur_kind;
  logic                                           cur_buffer;
  logic         [ CwBeatBits-1:0]                 cur_beats;
  logic         [ CwBeatBits-1:0]                 cur_count;
  logic                                           beat_in;
  logic                                           final_in;

  assign cur_kind   = data_soft_start_valid ? data_soft_start.op : op_kind_q;
  assign cur_buffer = data_soft_start_valid ? data_soft_start.buffer : op_buffer_q;
  assign cur_beats  = data_soft_start_valid ? data_soft_start.beats : op_beats_q;
  assign cur_count  = data_soft_start_valid ? '0 : op_count_q;
  assign beat_in    = data_soft_beat_valid && (data_soft_start_valid || op_active_q);
  assign final_in   = beat_in && (cur_kind == SoftFinal);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_active_q  <= 1'b0;
      op_kind_q    <= SoftInit;
      op_buffer_q  <= 1'b0;
      op_beats_q   <= '0;
      op_count_q   <= '0;
      passed_q     <= '0;
      length_q     <= '0;
      read_done_q  <= '0;
      write_done_q <= '0;
      gap_q        <= '1;
    end else begin
      if (data_soft_start_valid) begin
        op_kind_q                        <= data_soft_start.op;
        op_buffer_q                      <= data_soft_start.buffer;
        op_beats_q                       <= data_soft_start.beats;
        op_count_q                       <= '0;
        op_active_q                      <= 1'b1;
        passed_q[data_soft_start.buffer] <= '0;
        length_q[data_soft_start.buffer] <= data_soft_start.beats;
      end
      if (beat_in) begin
        op_count_q           <= cur_count + 1'b1;
        passed_q[cur_buffer] <= cur_count + 1'b1;
        if ((cur_count + 1'b1) == cur_beats) begin
          op_active_q <= 1'b0;
        end
      end
      if (cmd_data_flush) begin
        op_active_q <= 1'b0;
      end
      for (int b = 0; b < BufferCount; b++) begin
        if (beat_in && (cur_buffer == 1'(b))) begin
          gap_q[b] <= GapBits'(1);
        end else if (gap_q[b] != '1) begin
          gap_q[b] <= gap_q[b] + 1'b1;
        end
        if (ram_read[b]) begin
          read_done_q[b][ram_addr[b]] <= 1'b1;
        end
        if (ram_write[b]) begin
          write_done_q[b][ram_addr[b]] <= 1'b1;
        end
      end

      // A write in the cycle of a start belongs to the operation before it
      if (data_soft_start_valid) begin
        read_done_q[data_soft_start.buffer]  <= '0;
        write_done_q[data_soft_start.buffer] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  a_beat_in_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_soft_beat_valid |-> data_soft_start_valid || op_active_q);

  a_start_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_soft_start_valid |->
      (data_soft_start.beats != '0) && (data_soft_start.beats <= CwBeatBits'(CwBeatsMax)));

  a_start_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_soft_start_valid |->
      ((data_soft_start.op == SoftInit) == (data_soft_start.soft_index == SoftIndexBits'(SoftCentre))) &&
      ((data_soft_start.op == SoftFinal) == (data_soft_start.soft_index == SoftIndexBits'(SoftReads - 1))) &&
      (data_soft_start.soft_index < SoftIndexBits'(SoftReads)));

  a_same_buffer_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_soft_start_valid |-> 32'(gap_q[data_soft_start.buffer]) >= SameBufferGap);

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  a_state_after_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    final_in |-> ##SoftLatency soft_data_state_valid);

  a_state_only_final :
  assert property (@(posedge clk) disable iff (!rst_n) soft_data_state_valid |-> $past(
      final_in, SoftLatency
  ));

  // ---------------------------------------------------------------------------
  // RAM ports
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BufferCount; b++) begin : g_buffer
    logic [CwBeatBits:0] word_end;

    assign word_end = (CwBeatBits + 1)'({ram_addr[b], 1'b0}) + (CwBeatBits + 1)'(2);

    a_port_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n) !(ram_read[b] && ram_write[b]));

    a_read_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_read[b] |-> 32'(ram_addr[b]) < SoftWords);

    a_read_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_read[b] |-> !read_done_q[b][ram_addr[b]]);

    a_write_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_write[b] |-> !write_done_q[b][ram_addr[b]]);

    // A full word needs both of its beats, a half word is the last beat of
    // an odd length
    a_write_after_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_write[b] |->
        (slot_mask[SoftWordBits-1] ?
          ({1'b0, passed_q[b]} >= word_end) :
          (({1'b0, passed_q[b]} == word_end - 1'b1) &&
           ({1'b0, length_q[b]} == word_end - 1'b1))));
  end

  a_slot_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_push && slot_valid_q |-> ram_write[slot_buffer] || slot_drop);

  a_flush_drops_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_drop |-> cmd_data_flush && (ram_write == '0));

  // verilator lint_off UNUSEDSIGNAL
  // The beat payload is checked by the testbench's model
  logic [BeatBits-1:0] unused_beat;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_beat = data_soft_beat;

endmodule

bind ryg_rrs_soft_buf ryg_rrs_soft_buf_chk u_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .data_soft_start_valid(data_soft_start_valid),
    .data_soft_start      (data_soft_start),
    .data_soft_beat_valid (data_soft_beat_valid),
    .data_soft_beat       (data_soft_beat),
    .cmd_data_flush       (cmd_data_flush),
    .soft_data_state_valid(soft_data_state_valid),
    .ram_read             (ram_read),
    .ram_write            (ram_write),
    .ram_addr             (ram_addr),
    .slot_mask            (slot_mask),
    .slot_push            (slot_push),
    .slot_valid_q         (slot_valid_q),
    .slot_drop            (slot_drop),
    .slot_buffer          (slot_q.buffer)
);
