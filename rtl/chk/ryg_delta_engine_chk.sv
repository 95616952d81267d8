// =============================================================================
// ryg_delta_engine_chk.sv
// Handshake, queue and ordering checks of the delta engine
// =============================================================================

module ryg_delta_engine_chk
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                           phy_data_valid,
    input logic                           phy_data_ready,
    input logic                           seq_dlt_dout_start,
    input logic                           dlt_seq_credit,
    input logic                           dlt_seq_burst_busy,
    input logic                           dlt_seq_beat,
    input logic                           sweep_unit_stop,
    input logic                           dlt_sweep_read_done,
    input logic                           dlt_sweep_length_error,
    input logic                           dlt_sweep_idle,
    input logic                           dlt_hist_update_valid,
    input logic                           hist_dlt_update_ready,
    input hist_update_t                   dlt_hist_update,
    input logic                           dlt_wr_record_valid,
    input logic                           wr_dlt_record_ready,
    input read_record_t                   dlt_wr_record,
    input logic                           dlt_wr_window_valid,
    input logic                           wr_dlt_window_ready,
    input logic                           dlt_wr_window_buffer,
    input logic         [AxiAddrBits-1:0] dlt_wr_window_addr,
    input logic                           dlt_regs_stray_beat,
    input logic                           dlt_regs_stall,
    input logic                           dlt_regs_busy,

    // Internal
    input logic                       flush,
    input logic                       beat_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the control fields of the beat and of stage 2 are checked
    input beat_t                      beat_head,
    input stage_t                     s2_stage,
    // verilator lint_on UNUSEDSIGNAL
    input logic                       beat_pop,
    input logic   [BeatCountBits-1:0] beat_count,
    input logic                       end_error,
    input slot_t  [    SlotCount-1:0] slots,
    input logic   [   FlightBits-1:0] in_flight,
    input logic                       end_valid,
    input logic   [      TagBits-1:0] end_tag,
    input logic                       beat_overflow,
    input logic                       state_overflow,
    input logic                       class_overflow,
    input logic                       queue_overflow,
    input logic                       window_error,
    input logic                       cell_order_error,
    input logic   [              1:0] window_filling,
    input logic   [              1:0] window_dumping
);

  // ---------------------------------------------------------------------------
  // PHY data port
  // ---------------------------------------------------------------------------
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) phy_data_ready |=> phy_data_ready);

  a_no_stall_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(phy_data_ready) |-> !dlt_regs_stall);

  a_beat_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) dlt_seq_beat |-> $past(
      dlt_seq_burst_busy
  ) && !dlt_regs_stray_beat);

  // ---------------------------------------------------------------------------
  // Read credit
  // ---------------------------------------------------------------------------
  a_dout_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dlt_dout_start |-> dlt_seq_credit);

  a_credit_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dlt_dout_start |=> !dlt_seq_credit);

  // A DOUT never cuts a burst, and none follows a length error before the stop, so no
  // prefetched word is left behind to stall the next read
  a_credit_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) dlt_seq_credit |-> !dlt_seq_burst_busy);

  logic length_error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_error_seen_q <= 1'b0;
    end else if (sweep_unit_stop) begin
      length_error_seen_q <= 1'b0;
    end else if (dlt_sweep_length_error) begin
      length_error_seen_q <= 1'b1;
    end
  end

  a_no_dout_after_length_error :
  assert property (@(posedge clk) disable iff (!rst_n) seq_dlt_dout_start |-> !length_error_seen_q);

  // ---------------------------------------------------------------------------
  // Output handshakes hold until taken
  // ---------------------------------------------------------------------------
  a_update_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_hist_update_valid && !hist_dlt_update_ready |=>
      dlt_hist_update_valid && $stable(
      dlt_hist_update
  ));

  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_wr_record_valid && !wr_dlt_record_ready |=>
      dlt_wr_record_valid && $stable(
      dlt_wr_record
  ));

  a_window_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_wr_window_valid && !wr_dlt_window_ready |=>
      dlt_wr_window_valid && $stable(
      dlt_wr_window_buffer
  ) && $stable(
      dlt_wr_window_addr
  ));

  a_update_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlt_hist_update_valid |-> (dlt_hist_update.add_a != '0) || (dlt_hist_update.add_b != '0));

  // ---------------------------------------------------------------------------
  // Internal queues never overflow
  // ---------------------------------------------------------------------------
  a_beat_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_overflow);

  a_beat_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) beat_count <= BeatCountBits'(BeatLevelMax));

  a_state_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !state_overflow);

  a_class_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) !class_overflow);

  a_output_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow);

  a_window_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) !window_error);

  a_window_owner :
  assert property (@(posedge clk) disable iff (!rst_n) (window_filling & window_dumping) == '0);

  // ---------------------------------------------------------------------------
  // Ordering and completion
  // ---------------------------------------------------------------------------
  a_cell_order :
  assert property (@(posedge clk) disable iff (!rst_n) !cell_order_error);

  // Entries of a read reach the cell stage with indices 0, 1, 2 and so on,
  // each once, and a read ends clean only on its page_beats-th beat
  logic [BeatIndexBits-1:0] cell_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_index_q <= '0;
    end else if (flush) begin
      cell_index_q <= '0;
    end else if (beat_pop) begin
      cell_index_q <= beat_head.last ? '0 : beat_head.index + 1'b1;
    end
  end

  a_cell_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_pop && !flush |-> beat_valid && (beat_head.index == cell_index_q));

  a_clean_end_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_pop && !flush && beat_head.last && !beat_head.error |->
      !beat_head.marker && (beat_head.index + 1'b1 == slots[beat_head.tag[0]].beats));

  a_end_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_valid && !end_error |=> dlt_sweep_read_done);

  a_end_length_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_valid && end_error |=> dlt_sweep_length_error);

  a_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 (dlt_sweep_read_done || dlt_sweep_length_error) |-> $past(
      end_valid
  ));

  a_stop_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_unit_stop |=> (beat_count == '0) && !s2_stage.valid && !end_valid ##1 !end_valid);

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= FlightBits'(SlotCount));

  a_end_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_valid |-> slots[end_tag[0]].valid && (slots[end_tag[0]].tag == end_tag));

  a_done_or_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(dlt_sweep_read_done && dlt_sweep_length_error));

  a_no_done_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_unit_stop |=> !dlt_sweep_read_done && !dlt_sweep_length_error);

  a_stop_clears_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_unit_stop |=> !dlt_seq_burst_busy && (in_flight == '0));

  a_idle_no_burst :
  assert property (@(posedge clk) disable iff (!rst_n) dlt_sweep_idle |-> !dlt_seq_burst_busy);

  a_busy_is_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dlt_regs_busy == !dlt_sweep_idle);

  // verilator lint_off UNUSEDSIGNAL
  // Inputs listed for the bind by name, not every one is checked
  logic unused_inputs;
  assign unused_inputs = phy_data_valid;
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind ryg_delta_engine ryg_delta_engine_chk u_chk (.*);
