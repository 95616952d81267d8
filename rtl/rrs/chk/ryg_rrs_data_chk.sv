// =============================================================================
// ryg_rrs_data_chk.sv
// Beat accounting and LLR stream checks of the data path
// =============================================================================

module ryg_rrs_data_chk
  import ryg_pkg::BeatBits;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                        phy_data_valid,
    input logic                        phy_data_ready,
    input logic                        cmd_data_dout_valid,
    input logic                        data_cmd_dout_pop,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind and the length are checked here
    input rrs_dout_t                   cmd_data_dout,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        cmd_data_flush,
    input logic                        data_sched_poll_valid,
    input logic                        data_sched_burst_end_valid,
    input logic                        data_sched_first_beat_valid,
    input logic                        data_soft_start_valid,
    input logic                        data_soft_beat_valid,
    input logic                        soft_data_state_valid,
    input logic                        llr_valid,
    input logic      [LlrBeatBits-1:0] llr_data,
    input logic                        llr_last,
    input logic                        llr_aborted,
    input logic      [    TagBits-1:0] llr_tag,
    input logic                        llr_link_up,

    // Internal state
    input logic beat_fire,
    input logic beat_routed,
    input logic beat_stray,
    input logic close_cut,
    input logic map_valid,
    input logic map_soft
);

  localparam int unsigned BeatToLlr = SoftLatency + 2;
  localparam int unsigned CountBits = 32;

  logic                 delivery_open_q;
  logic [  TagBits-1:0] delivery_tag_q;
  logic [CountBits-1:0] beats_in_q;
  logic [CountBits-1:0] beats_routed_q;
  logic [CountBits-1:0] beats_stray_q;
  logic                 delivery_beat;

  assign delivery_beat = beat_routed &&
      ((cmd_data_dout.kind == DoutHard) || (cmd_data_dout.kind == DoutSoftLast));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivery_open_q <= 1'b0;
      delivery_tag_q  <= '0;
      beats_in_q      <= '0;
      beats_routed_q  <= '0;
      beats_stray_q   <= '0;
    end else begin
      if (llr_valid) begin
        delivery_open_q <= !llr_last;
        delivery_tag_q  <= llr_tag;
      end
      beats_in_q     <= beats_in_q + CountBits'(beat_fire);
      beats_routed_q <= beats_routed_q + CountBits'(beat_routed);
      beats_stray_q  <= beats_stray_q + CountBits'(beat_stray);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat accounting
  // ---------------------------------------------------------------------------
  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) phy_data_ready && llr_link_up);

  a_beat_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire == (phy_data_valid && phy_data_ready));

  a_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> (beat_routed != beat_stray));

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    beats_in_q == beats_routed_q + beats_stray_q);

  a_routed_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_routed |-> cmd_data_dout_valid && !cmd_data_flush);

  a_pop_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) data_cmd_dout_pop |-> beat_routed);

  a_dout_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_data_dout_valid |->
      (cmd_data_dout.beats != '0) && (cmd_data_dout.beats <= CwBeatBits'(CwBeatsMax)));

  a_report_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(data_sched_poll_valid && data_sched_burst_end_valid));

  // ---------------------------------------------------------------------------
  // Soft buffer alignment
  // ---------------------------------------------------------------------------
  a_soft_start_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_soft_start_valid |-> data_soft_beat_valid);

  a_soft_state_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (map_valid && map_soft) == soft_data_state_valid);

  // ---------------------------------------------------------------------------
  // LLR stream
  // ---------------------------------------------------------------------------
  a_delivery_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    delivery_beat || close_cut |-> ##BeatToLlr llr_valid);

  a_llr_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> $past(
      delivery_beat || close_cut, BeatToLlr
  ));

  a_first_beat_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_sched_first_beat_valid |-> ##(BeatToLlr - 1) llr_valid && !delivery_open_q);

  a_open_only_reported :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && !delivery_open_q |-> $past(
      data_sched_first_beat_valid, BeatToLlr - 1
  ));

  a_tag_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid && delivery_open_q |-> llr_tag == delivery_tag_q);

  a_aborted_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_aborted |-> llr_last);

  a_aborted_zero :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid && llr_aborted |-> llr_data == '0);

  a_flush_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_cut |-> ##BeatToLlr llr_valid && llr_last && llr_aborted);

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> llr_range_ok(llr_data));

  function automatic logic llr_range_ok(logic [LlrBeatBits-1:0] data);
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < BeatBits; i++) begin
      if (data[i*ChanLlrBits+:ChanLlrBits] == ChanLlrBits'(5'b10000)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

endmodule

bind ryg_rrs_data ryg_rrs_data_chk u_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .phy_data_valid             (phy_data_valid),
    .phy_data_ready             (phy_data_ready),
    .cmd_data_dout_valid        (cmd_data_dout_valid),
    .data_cmd_dout_pop          (data_cmd_dout_pop),
    .cmd_data_dout              (cmd_data_dout),
    .cmd_data_flush             (cmd_data_flush),
    .data_sched_poll_valid      (data_sched_poll_valid),
    .data_sched_burst_end_valid (data_sched_burst_end_valid),
    .data_sched_first_beat_valid(data_sched_first_beat_valid),
    .data_soft_start_valid      (data_soft_start_valid),
    .data_soft_beat_valid       (data_soft_beat_valid),
    .soft_data_state_valid      (soft_data_state_valid),
    .llr_valid                  (llr_valid),
    .llr_data                   (llr_data),
    .llr_last                   (llr_last),
    .llr_aborted                (llr_aborted),
    .llr_tag                    (llr_tag),
    .llr_link_up                (llr_link_up),
    .beat_fire                  (beat_fire),
    .beat_routed                (beat_routed),
    .beat_stray                 (beat_stray),
    .close_cut                  (close_cut),
    .map_valid                  (delay_valid_q[SoftLatency-1]),
    .map_soft                   (map_ctrl.soft_beat)
);
