// =============================================================================
// ryg_writer_axi_formal_sva.sv
// Concurrent assertions of the result writer proof
// =============================================================================

module ryg_writer_axi_formal_sva
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 ports and slave model
    input logic [AxiAddrBits-1:0] axi_awaddr,
    input logic [ AxiLenBits-1:0] axi_awlen,
    input logic                   axi_awvalid,
    input logic                   axi_wvalid,
    input logic                   axi_wlast,
    input logic                   w_fire,
    input logic                   w_last_expected,
    input logic [            7:0] aw_open_q,
    input logic [            7:0] w_owed_q,
    input logic [            7:0] w_owed,
    input logic [           12:0] aw_last_byte,

    // Tracked burst
    input logic       tracking_q,
    input logic       track_beat,
    input logic [3:0] track_len_q,
    input logic [3:0] track_sent_q,
    input logic [7:0] track_ahead_q,

    // Job model
    input logic                  cmpl_valid,
    input cmpl_t                 cmpl,
    input logic                  job_valid_q,
    input logic                  job_active_q,
    input logic                  job_end_sent_q,
    input logic                  job_pending_q,
    input logic  [JobIdBits-1:0] job_pending_id_q,
    input logic                  quiet_q,
    input logic                  sources_idle,
    input logic  [          2:0] job_state,
    input logic                  writer_empty,

    // Design state
    input logic        aborting_q,
    input logic        aw_valid_q,
    input logic        w_valid_q,
    input logic        w_last_q,
    input logic [ 7:0] w_credit,
    input logic [ 7:0] outstanding,
    input logic [ 5:0] buffer_count,
    input logic [ 4:0] buffer_read_ptr,
    input logic [ 4:0] buffer_write_ptr,
    input logic [31:0] buffer_last,
    input logic [ 2:0] command_count,
    input logic [ 1:0] command_read_ptr,
    input logic [ 1:0] command_write_ptr,
    input logic        arbiter_busy,
    input logic [ 7:0] beats_placed,
    input logic [31:0] last_expected,
    input logic [31:0] last_known,
    input logic        aw_fits,
    input logic        arbiter_fits,
    input logic        commands_fit,
    input logic        sources_fit
);

  localparam int unsigned OutstandingMax = 8;
  localparam int unsigned BoundaryBytes = 4096;
  localparam logic [2:0] JobStateIdle = 3'd0;
  localparam logic [2:0] JobStateResponse = 3'd4;

  // ---------------------------------------------------------------------------
  // Burst shape
  // ---------------------------------------------------------------------------
  p_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awlen < AxiLenBits'(AxiBurstMax));

  p_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> (aw_last_byte < 13'(BoundaryBytes)) && (axi_awaddr[2:0] == '0));

  // ---------------------------------------------------------------------------
  // Bursts whole in the buffer, beats owed and responses outstanding
  // ---------------------------------------------------------------------------
  p_aw_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> 8'(buffer_count) + 8'(w_valid_q) >= w_owed);

  p_w_owed :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> w_owed != '0);

  p_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open_q <= 8'(OutstandingMax));

  // ---------------------------------------------------------------------------
  // WLAST of every burst
  // ---------------------------------------------------------------------------
  p_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> axi_wlast == w_last_expected);

  p_wlast_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_beat |-> axi_wlast == (track_sent_q == track_len_q));

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  p_cmpl_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmpl_valid |-> (aw_open_q == '0) && (w_owed_q == '0) && !axi_awvalid && !axi_wvalid);

  p_cmpl_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q |-> !axi_awvalid);

  p_cmpl_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmpl_valid |-> job_pending_q && (cmpl.job_id == job_pending_id_q));

  // ---------------------------------------------------------------------------
  // Inductive lemmas
  // ---------------------------------------------------------------------------
  l_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    (outstanding == aw_open_q + 8'(aw_valid_q)) && (outstanding <= 8'(OutstandingMax)));

  l_owed :
  assert property (@(posedge clk) disable iff (!rst_n) w_owed == w_credit + 8'(w_valid_q));

  l_buffer_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_write_ptr == 5'(buffer_read_ptr + 5'(buffer_count)))
      && (command_write_ptr == 2'(command_read_ptr + 2'(command_count)))
      && (buffer_count <= 6'd32) && (command_count <= 3'd4));

  l_buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (w_credit <= 8'(buffer_count))
      && (aborting_q ? (8'(buffer_count) >= beats_placed) : (8'(buffer_count) == beats_placed)));

  l_buffer_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    (buffer_last & last_known) == (last_expected & last_known));

  l_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    aborting_q |-> (command_count == '0) && !arbiter_busy);

  l_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    tracking_q |-> (track_sent_q <= track_len_q) && ((track_ahead_q == '0) || (track_sent_q == '0))
      && (10'(track_ahead_q) + 10'(track_len_q) + 10'd1 <= 10'(w_owed_q) + 10'(track_sent_q))
      && (((track_ahead_q == '0) && w_valid_q) -> (w_last_q == (track_sent_q == track_len_q))));

  l_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!aw_valid_q || aw_fits) && (!arbiter_busy || arbiter_fits) && commands_fit && sources_fit);

  l_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    (job_state <= JobStateResponse)
      && (!job_valid_q || (!job_pending_q && job_active_q && job_end_sent_q))
      && (job_pending_q == ((job_state != JobStateIdle) || cmpl_valid))
      && (!job_pending_q || (job_active_q && job_end_sent_q)));

  l_cmpl_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmpl_valid |-> writer_empty && (job_state == JobStateIdle) && sources_idle);

  l_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet_q |-> writer_empty && (job_state == JobStateIdle) && sources_idle && !job_pending_q
      && !cmpl_valid);

endmodule

bind ryg_writer_axi_formal ryg_writer_axi_formal_sva u_sva (.*);
