// =============================================================================
// ryg_result_writer.sv
// AXI4 result writer
// =============================================================================

module ryg_result_writer
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Abort
    input logic regs_engine_abort,
    input logic queue_wr_job_active,

    // Delta engine records and window dumps
    input  logic                              dlt_wr_record_valid,
    output logic                              wr_dlt_record_ready,
    input  read_record_t                      dlt_wr_record,
    input  logic                              dlt_wr_window_valid,
    output logic                              wr_dlt_window_ready,
    input  logic                              dlt_wr_window_buffer,
    input  logic         [   AxiAddrBits-1:0] dlt_wr_window_addr,
    output logic                              wr_dlt_window_done,
    output logic                              wr_dlt_window_read_valid,
    output logic                              wr_dlt_window_read_buffer,
    output logic         [WindowAddrBits-1:0] wr_dlt_window_read_addr,
    input  logic         [WindowWordBits-1:0] dlt_wr_window_read_data,

    // Sweep controller page records and job ends
    input  logic         sweep_wr_page_valid,
    output logic         wr_sweep_page_ready,
    input  page_record_t sweep_wr_page,
    input  logic         sweep_wr_job_valid,
    output logic         wr_sweep_job_ready,
    input  job_end_t     sweep_wr_job,

    // LLR results
    input llr_result_t llr_wr_result,

    // Histogram dump reads
    output logic                        wr_hist_read_valid,
    input  logic                        hist_wr_read_ready,
    output logic      [BinAddrBits-1:0] wr_hist_read_bin,
    input  logic                        hist_wr_read_data_valid,
    input  bin_pair_t                   hist_wr_read_data,
    output logic                        wr_hist_release,

    // Completion
    output logic  wr_queue_cmpl_valid,
    output cmpl_t wr_queue_cmpl,

    // AXI4 write address
    output logic [  AxiIdBits-1:0] axi_awid,
    output logic [AxiAddrBits-1:0] axi_awaddr,
    output logic [ AxiLenBits-1:0] axi_awlen,
    output logic [            2:0] axi_awsize,
    output logic [            1:0] axi_awburst,
    output logic [            3:0] axi_awcache,
    output logic [            2:0] axi_awprot,
    output logic                   axi_awvalid,
    input  logic                   axi_awready,

    // AXI4 write data
    output logic [AxiDataBits-1:0] axi_wdata,
    output logic [            7:0] axi_wstrb,
    output logic                   axi_wlast,
    output logic                   axi_wvalid,
    input  logic                   axi_wready,

    // AXI4 write response
    input  logic [AxiIdBits-1:0] axi_bid,
    input  logic [          1:0] axi_bresp,
    input  logic                 axi_bvalid,
    output logic                 axi_bready,

    output logic wr_regs_busy
);

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  localparam int unsigned Sources = 3;
  localparam int unsigned SourceRecords = 0;
  localparam int unsigned SourceWindow = 1;
  localparam int unsigned SourceJob = 2;
  localparam int unsigned BurstBeatBits = $clog2(AxiBurstMax + 1);
  localparam int unsigned LenBits = $clog2(AxiBurstMax);

  logic                                  wr_stop;
  logic [Sources-1:0]                    source_burst_valid;
  logic [Sources-1:0]                    source_burst_grant;
  logic [Sources-1:0][  AxiAddrBits-1:0] source_burst_addr;
  logic [Sources-1:0][BurstBeatBits-1:0] source_burst_beats;
  logic [Sources-1:0]                    source_beat_valid;
  logic [Sources-1:0]                    source_beat_take;
  logic [Sources-1:0][     BeatBits-1:0] source_beat_data;
  logic                                  records_idle;
  logic                                  window_idle;
  logic                                  job_busy;

  ryg_writer_records u_records (
      .clk                (clk),
      .rst_n              (rst_n),
      .stop               (wr_stop),
      .dlt_wr_record_valid(dlt_wr_record_valid),
      .wr_dlt_record_ready(wr_dlt_record_ready),
      .dlt_wr_record      (dlt_wr_record),
      .sweep_wr_page_valid(sweep_wr_page_valid),
      .wr_sweep_page_ready(wr_sweep_page_ready),
      .sweep_wr_page      (sweep_wr_page),
      .burst_valid        (source_burst_valid[SourceRecords]),
      .burst_grant        (source_burst_grant[SourceRecords]),
      .burst_addr         (source_burst_addr[SourceRecords]),
      .burst_beats        (source_burst_beats[SourceRecords]),
      .beat_valid         (source_beat_valid[SourceRecords]),
      .beat_take          (source_beat_take[SourceRecords]),
      .beat_data          (source_beat_data[SourceRecords]),
      .idle               (records_idle)
  );

  ryg_writer_window u_window (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .stop                     (wr_stop),
      .dlt_wr_window_valid      (dlt_wr_window_valid),
      .wr_dlt_window_ready      (wr_dlt_window_ready),
      .dlt_wr_window_buffer     (dlt_wr_window_buffer),
      .dlt_wr_window_addr       (dlt_wr_window_addr),
      .wr_dlt_window_done       (wr_dlt_window_done),
      .wr_dlt_window_read_valid (wr_dlt_window_read_valid),
      .wr_dlt_window_read_buffer(wr_dlt_window_read_buffer),
      .wr_dlt_window_read_addr  (wr_dlt_window_read_addr),
      .dlt_wr_window_read_data  (dlt_wr_window_read_data),
      .burst_valid              (source_burst_valid[SourceWindow]),
      .burst_grant              (source_burst_grant[SourceWindow]),
      .burst_addr               (source_burst_addr[SourceWindow]),
      .burst_beats              (source_burst_beats[SourceWindow]),
      .beat_valid               (source_beat_valid[SourceWindow]),
      .beat_take                (source_beat_take[SourceWindow]),
      .beat_data                (source_beat_data[SourceWindow]),
      .idle                     (window_idle)
  );

  // ---------------------------------------------------------------------------
  // Job end and completion
  // ---------------------------------------------------------------------------
  logic wr_sources_idle;
  logic wr_writes_idle;
  logic arbiter_idle;
  logic axi_idle;
  logic response_error;

  assign wr_sources_idle = records_idle && window_idle;
  assign wr_writes_idle  = arbiter_idle && axi_idle;

  ryg_writer_job u_job (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_engine_abort      (regs_engine_abort),
      .queue_wr_job_active    (queue_wr_job_active),
      .stop                   (wr_stop),
      .sweep_wr_job_valid     (sweep_wr_job_valid),
      .wr_sweep_job_ready     (wr_sweep_job_ready),
      .sweep_wr_job           (sweep_wr_job),
      .llr_wr_result          (llr_wr_result),
      .wr_hist_read_valid     (wr_hist_read_valid),
      .hist_wr_read_ready     (hist_wr_read_ready),
      .wr_hist_read_bin       (wr_hist_read_bin),
      .hist_wr_read_data_valid(hist_wr_read_data_valid),
      .hist_wr_read_data      (hist_wr_read_data),
      .wr_hist_release        (wr_hist_release),
      .wr_queue_cmpl_valid    (wr_queue_cmpl_valid),
      .wr_queue_cmpl          (wr_queue_cmpl),
      .sources_idle           (wr_sources_idle),
      .writes_idle            (wr_writes_idle),
      .response_error         (response_error),
      .busy                   (job_busy),
      .burst_valid            (source_burst_valid[SourceJob]),
      .burst_grant            (source_burst_grant[SourceJob]),
      .burst_addr             (source_burst_addr[SourceJob]),
      .burst_beats            (source_burst_beats[SourceJob]),
      .beat_valid             (source_beat_valid[SourceJob]),
      .beat_take              (source_beat_take[SourceJob]),
      .beat_data              (source_beat_data[SourceJob])
  );

  // ---------------------------------------------------------------------------
  // Arbitration and burst buffer
  // ---------------------------------------------------------------------------
  logic                   buffer_beat_valid;
  logic                   buffer_beat_ready;
  logic [   BeatBits-1:0] buffer_beat_data;
  logic                   buffer_beat_last;
  logic                   buffer_burst_valid;
  logic                   buffer_burst_ready;
  logic [AxiAddrBits-1:0] buffer_burst_addr;
  logic [    LenBits-1:0] buffer_burst_len;

  ryg_writer_arbiter #(
      .Sources(Sources)
  ) u_arbiter (
      .clk               (clk),
      .rst_n             (rst_n),
      .stop              (wr_stop),
      .burst_valid       (source_burst_valid),
      .burst_grant       (source_burst_grant),
      .burst_addr        (source_burst_addr),
      .burst_beats       (source_burst_beats),
      .beat_valid        (source_beat_valid),
      .beat_take         (source_beat_take),
      .beat_data         (source_beat_data),
      .buffer_beat_valid (buffer_beat_valid),
      .buffer_beat_ready (buffer_beat_ready),
      .buffer_beat_data  (buffer_beat_data),
      .buffer_beat_last  (buffer_beat_last),
      .buffer_burst_valid(buffer_burst_valid),
      .buffer_burst_ready(buffer_burst_ready),
      .buffer_burst_addr (buffer_burst_addr),
      .buffer_burst_len  (buffer_burst_len),
      .idle              (arbiter_idle)
  );

  ryg_writer_axi u_axi (
      .clk               (clk),
      .rst_n             (rst_n),
      .stop              (wr_stop),
      .buffer_beat_valid (buffer_beat_valid),
      .buffer_beat_ready (buffer_beat_ready),
      .buffer_beat_data  (buffer_beat_data),
      .buffer_beat_last  (buffer_beat_last),
      .buffer_burst_valid(buffer_burst_valid),
      .buffer_burst_ready(buffer_burst_ready),
      .buffer_burst_addr (buffer_burst_addr),
      .buffer_burst_len  (buffer_burst_len),
      .axi_awid          (axi_awid),
      .axi_awaddr        (axi_awaddr),
      .axi_awlen         (axi_awlen),
      .axi_awsize        (axi_awsize),
      .axi_awburst       (axi_awburst),
      .axi_awcache       (axi_awcache),
      .axi_awprot        (axi_awprot),
      .axi_awvalid       (axi_awvalid),
      .axi_awready       (axi_awready),
      .axi_wdata         (axi_wdata),
      .axi_wstrb         (axi_wstrb),
      .axi_wlast         (axi_wlast),
      .axi_wvalid        (axi_wvalid),
      .axi_wready        (axi_wready),
      .axi_bid           (axi_bid),
      .axi_bresp         (axi_bresp),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .response_error    (response_error),
      .idle              (axi_idle)
  );

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  logic busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= job_busy || !wr_sources_idle || !wr_writes_idle;
    end
  end

  assign wr_regs_busy = busy_q;

endmodule
