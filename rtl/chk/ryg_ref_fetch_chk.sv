// =============================================================================
// ryg_ref_fetch_chk.sv
// AXI read, request and buffer checks of the map fetch
// =============================================================================

module ryg_ref_fetch_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             sweep_unit_stop,
    input logic             sweep_fetch_req_valid,
    input logic             fetch_sweep_req_ready,
    input fetch_req_t       sweep_fetch_req,
    input logic             fetch_sweep_error,
    input logic       [1:0] fetch_dlt_map_ready,
    input logic             fetch_regs_busy,

    input logic [  AxiIdBits-1:0] axi_arid,
    input logic [AxiAddrBits-1:0] axi_araddr,
    input logic [ AxiLenBits-1:0] axi_arlen,
    input logic [            2:0] axi_arsize,
    input logic [            1:0] axi_arburst,
    input logic [            3:0] axi_arcache,
    input logic [            2:0] axi_arprot,
    input logic                   axi_arvalid,
    input logic                   axi_arready,
    input logic                   axi_rlast,
    input logic                   axi_rvalid,
    input logic                   axi_rready,

    input logic [1:0] loading_q,
    input logic [1:0] ready_q,
    input logic [1:0] failed_q,
    input logic       error_q,
    input logic [2:0] burst_count,
    input logic [2:0] discard_q,
    input logic [1:0] ram_write,
    input logic [1:0] ram_read
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageOffsetBits = $clog2(PageBytes);
  localparam int unsigned BeatBytes = AxiDataBits / 8;
  localparam int unsigned BurstsMax = 4;
  localparam int unsigned BurstCountBits = 3;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  logic                      request_fire;
  logic                      ar_fire;
  logic                      r_fire;
  logic [  PageOffsetBits:0] ar_end;
  logic [BurstCountBits-1:0] issued_q;

  assign request_fire = sweep_fetch_req_valid && fetch_sweep_req_ready;
  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire = axi_rvalid && axi_rready;
  assign ar_end = {1'b0, axi_araddr[PageOffsetBits-1:0]} +
      ((PageOffsetBits + 1)'(axi_arlen) + 1'b1) * (PageOffsetBits + 1)'(BeatBytes);

  // Bursts whose AR has been taken and whose last beat has not arrived
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + BurstCountBits'(ar_fire) - BurstCountBits'(r_fire && axi_rlast);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Checked from the second reset cycle on, so that a reset that is already
  // low at time zero has had a clock edge to act on
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !axi_arvalid && !axi_rready && !fetch_sweep_req_ready && !fetch_sweep_error &&
      (fetch_dlt_map_ready == '0) && !fetch_regs_busy);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_fetch_req_valid && !fetch_sweep_req_ready && !sweep_unit_stop |=>
      sweep_unit_stop || (sweep_fetch_req_valid && $stable(
      sweep_fetch_req
  )));

  a_request_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_fire |-> !loading_q[sweep_fetch_req.buffer] && !ready_q[sweep_fetch_req.buffer]);

  a_request_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_fetch_req_valid |-> (sweep_fetch_req.page_beats != '0) &&
      (sweep_fetch_req.page_beats <= BeatIndexBits'(PageBeatsMax)));

  a_request_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_fetch_req_valid |-> sweep_fetch_req.addr[2:0] == '0);

  // ---------------------------------------------------------------------------
  // Read address channel
  // ---------------------------------------------------------------------------
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=>
      axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ));

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> (axi_arid == '0) && (axi_arsize == 3'd3) && (axi_arburst == 2'b01) &&
      (axi_arcache == 4'b0011) && (axi_arprot == '0));

  a_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_arlen < AxiLenBits'(AxiBurstMax));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> axi_araddr[2:0] == '0);

  a_ar_4kb :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> ar_end <= (PageOffsetBits + 1)'(PageBytes));

  a_ar_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q <= BurstCountBits'(BurstsMax));

  a_ar_none_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_q |-> !$rose(axi_arvalid));

  a_ar_none_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_unit_stop |=> !$rose(axi_arvalid));

  // ---------------------------------------------------------------------------
  // Read data channel
  // ---------------------------------------------------------------------------
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rready);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> issued_q != '0);

  // ---------------------------------------------------------------------------
  // Buffers and errors
  // ---------------------------------------------------------------------------
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    a_ready_not_loading :
    assert property (@(posedge clk) disable iff (!rst_n) !(ready_q[buffer] && loading_q[buffer]));

    a_failed_not_ready :
    assert property (@(posedge clk) disable iff (!rst_n) failed_q[buffer] |-> !ready_q[buffer]);

    a_read_write_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(ram_write[buffer] && ram_read[buffer]));
  end

  a_error_once :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_sweep_error |-> error_q && !$past(
      error_q
  ));

  a_stop_frees :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_unit_stop |=> (fetch_dlt_map_ready == '0) && !error_q);

  a_discard_bound :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q <= burst_count);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_regs_busy == ((burst_count != '0) || (loading_q != '0)));

endmodule

bind ryg_ref_fetch ryg_ref_fetch_chk u_chk (.*);
