// =============================================================================
// ryg_rls_top.sv
// Read-level sweep and histogram engine, top level
// =============================================================================

module ryg_rls_top
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                   apb_psel,
    input  logic                   apb_penable,
    input  logic                   apb_pwrite,
    input  logic [ApbAddrBits-1:0] apb_paddr,
    input  logic [ApbDataBits-1:0] apb_pwdata,
    input  logic [            3:0] apb_pstrb,
    input  logic [            2:0] apb_pprot,
    output logic [ApbDataBits-1:0] apb_prdata,
    output logic                   apb_pready,
    output logic                   apb_pslverr,
    output logic                   irq,

    // PHY command entries
    output logic       phy_cmd_valid,
    input  logic       phy_cmd_ready,
    output phy_entry_t phy_cmd_entry,
    output logic       phy_flush,

    // PHY read data
    input  logic                phy_data_valid,
    output logic                phy_data_ready,
    input  logic [BeatBits-1:0] phy_data,
    input  logic                phy_data_last,

    // AXI4 master, write address
    output logic [  AxiIdBits-1:0] axi_awid,
    output logic [AxiAddrBits-1:0] axi_awaddr,
    output logic [ AxiLenBits-1:0] axi_awlen,
    output logic [            2:0] axi_awsize,
    output logic [            1:0] axi_awburst,
    output logic [            3:0] axi_awcache,
    output logic [            2:0] axi_awprot,
    output logic                   axi_awvalid,
    input  logic                   axi_awready,

    // AXI4 master, write data
    output logic [AxiDataBits-1:0] axi_wdata,
    output logic [            7:0] axi_wstrb,
    output logic                   axi_wlast,
    output logic                   axi_wvalid,
    input  logic                   axi_wready,

    // AXI4 master, write response
    input  logic [AxiIdBits-1:0] axi_bid,
    input  logic [          1:0] axi_bresp,
    input  logic                 axi_bvalid,
    output logic                 axi_bready,

    // AXI4 master, read address
    output logic [  AxiIdBits-1:0] axi_arid,
    output logic [AxiAddrBits-1:0] axi_araddr,
    output logic [ AxiLenBits-1:0] axi_arlen,
    output logic [            2:0] axi_arsize,
    output logic [            1:0] axi_arburst,
    output logic [            3:0] axi_arcache,
    output logic [            2:0] axi_arprot,
    output logic                   axi_arvalid,
    input  logic                   axi_arready,

    // AXI4 master, read data
    input  logic [  AxiIdBits-1:0] axi_rid,
    input  logic [AxiDataBits-1:0] axi_rdata,
    input  logic [            1:0] axi_rresp,
    input  logic                   axi_rlast,
    input  logic                   axi_rvalid,
    output logic                   axi_rready
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;

  ryg_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Inter-unit wiring
  // ---------------------------------------------------------------------------
  // Registers and job queue
  logic                                 regs_queue_push;
  desc_t                                regs_queue_desc;
  logic                                 regs_queue_pop;
  logic                                 regs_queue_resume;
  logic                                 regs_engine_abort;
  logic                                 queue_regs_full;
  logic                                 queue_regs_cmpl_valid;
  cmpl_t                                queue_regs_cmpl;
  logic            [               3:0] queue_regs_desc_count;
  logic                                 queue_sweep_job_live;
  logic            [               4:0] queue_regs_cmpl_count;
  logic                                 queue_regs_halted;
  logic                                 queue_regs_cmpl_posted;
  logic                                 queue_regs_job_active;
  logic                                 queue_wr_job_active;

  // Registers and command tables
  logic                                 regs_seq_table_write_valid;
  table_write_t                         regs_seq_table_write;
  logic                                 regs_seq_table_read_valid;
  table_write_t                         regs_seq_table_read;
  logic                                 seq_regs_table_read_data_valid;
  logic            [              31:0] seq_regs_table_read_data;
  logic            [              31:0] regs_seq_watchdog;

  // Registers and histogram readback
  logic                                 regs_hist_read_valid;
  hist_host_addr_t                      regs_hist_read_addr;
  logic                                 hist_regs_read_ready;
  logic                                 hist_regs_read_data_valid;
  logic            [       BinBits-1:0] hist_regs_read_data;
  logic            [      SetCount-1:0] regs_hist_release;
  set_state_e      [      SetCount-1:0] hist_regs_set_state;
  logic                                 hist_regs_saturated;

  // Status and counters
  logic                                 sweep_regs_busy;
  logic                                 seq_regs_busy;
  logic                                 dlt_regs_busy;
  logic                                 hist_regs_busy;
  logic                                 llr_regs_busy;
  logic                                 wr_regs_busy;
  logic                                 fetch_regs_busy;
  logic                                 sweep_regs_page_done;
  logic                                 dlt_regs_read_done;
  logic                                 dlt_regs_stray_beat;
  logic                                 dlt_regs_stall;
  logic                                 seq_regs_dout_hold;
  logic                                 seq_regs_restore_pending;
  logic                                 regs_seq_restore_discard;

  // Queue and sweep controller
  logic                                 queue_sweep_job_valid;
  desc_t                                queue_sweep_job;
  logic                                 sweep_queue_job_ready;
  logic                                 sweep_queue_halt;

  // Sweep controller and sequencer
  logic                                 sweep_seq_req_valid;
  seq_req_t                             sweep_seq_req;
  logic                                 seq_sweep_req_ready;
  logic                                 seq_sweep_idle;
  logic                                 seq_sweep_timeout;
  logic                                 seq_sweep_restore_timeout;
  logic            [LevelEntryBits-1:0] sweep_seq_level_select;
  level_entry_t                         seq_sweep_level_entry;
  logic                                 sweep_unit_stop;
  logic                                 sweep_seq_stop;

  // Sequencer and delta engine
  logic                                 dlt_seq_credit;
  logic                                 seq_dlt_dout_start;
  read_ctx_t                            seq_dlt_ctx;
  logic                                 dlt_seq_burst_busy;
  logic                                 dlt_seq_beat;

  // Delta engine and sweep controller
  logic                                 dlt_sweep_read_done;
  logic            [ CellCountBits-1:0] dlt_sweep_conducting;
  logic                                 dlt_sweep_length_error;
  logic                                 dlt_sweep_idle;

  // Delta engine and histogram
  logic                                 dlt_hist_update_valid;
  logic                                 hist_dlt_update_ready;
  hist_update_t                         dlt_hist_update;
  logic                                 hist_dlt_set_ready;

  // Sweep controller and histogram
  logic                                 sweep_hist_acquire;
  logic                                 sweep_hist_hold;
  logic                                 hist_sweep_set_ready;
  logic                                 hist_sweep_set_index;
  logic                                 hist_sweep_set_owned;
  logic                                 sweep_hist_drain;
  logic                                 hist_sweep_update_idle;
  logic                                 hist_sweep_saturated;

  // Delta engine and writer
  logic                                 dlt_wr_record_valid;
  logic                                 wr_dlt_record_ready;
  read_record_t                         dlt_wr_record;
  logic                                 dlt_wr_window_valid;
  logic                                 wr_dlt_window_ready;
  logic                                 dlt_wr_window_buffer;
  logic            [   AxiAddrBits-1:0] dlt_wr_window_addr;
  logic                                 wr_dlt_window_done;
  logic                                 wr_dlt_window_read_valid;
  logic                                 wr_dlt_window_read_buffer;
  logic            [WindowAddrBits-1:0] wr_dlt_window_read_addr;
  logic            [WindowWordBits-1:0] dlt_wr_window_read_data;

  // Delta engine and class map
  logic            [               1:0] fetch_dlt_map_ready;
  logic                                 dlt_fetch_class_read_valid;
  logic                                 dlt_fetch_class_read_buffer;
  logic            [ PairIndexBits-1:0] dlt_fetch_class_read_addr;
  logic            [ ClassWordBits-1:0] fetch_dlt_class_read_data;
  logic                                 dlt_fetch_map_release;
  logic                                 dlt_fetch_map_release_buffer;

  // Sweep controller and reference fetch
  logic                                 sweep_fetch_req_valid;
  logic                                 fetch_sweep_req_ready;
  fetch_req_t                           sweep_fetch_req;
  logic                                 fetch_sweep_error;

  // Sweep controller, LLR unit and writer
  logic                                 sweep_llr_start;
  llr_req_t                             sweep_llr_req;
  logic                                 llr_sweep_done;
  llr_result_t                          llr_wr_result;
  llr_result_t                          llr_regs_result;
  logic                                 sweep_wr_page_valid;
  logic                                 wr_sweep_page_ready;
  page_record_t                         sweep_wr_page;
  logic                                 sweep_wr_job_valid;
  logic                                 wr_sweep_job_ready;
  job_end_t                             sweep_wr_job;

  // Histogram streams
  logic                                 llr_hist_read_valid;
  logic                                 hist_llr_read_ready;
  logic            [   BinAddrBits-1:0] llr_hist_read_bin;
  logic                                 hist_llr_read_data_valid;
  bin_pair_t                            hist_llr_read_data;
  logic                                 wr_hist_read_valid;
  logic                                 hist_wr_read_ready;
  logic            [   BinAddrBits-1:0] wr_hist_read_bin;
  logic                                 hist_wr_read_data_valid;
  bin_pair_t                            hist_wr_read_data;
  logic                                 wr_hist_release;

  // Writer and queue
  logic                                 wr_queue_cmpl_valid;
  cmpl_t                                wr_queue_cmpl;

  // ---------------------------------------------------------------------------
  // Registers and job queue
  // ---------------------------------------------------------------------------
  ryg_apb_regs u_regs (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (apb_pprot),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (apb_pready),
      .apb_pslverr                   (apb_pslverr),
      .irq                           (irq),
      .regs_queue_push               (regs_queue_push),
      .regs_queue_desc               (regs_queue_desc),
      .regs_queue_pop                (regs_queue_pop),
      .regs_queue_resume             (regs_queue_resume),
      .regs_engine_abort             (regs_engine_abort),
      .queue_regs_full               (queue_regs_full),
      .queue_regs_cmpl_valid         (queue_regs_cmpl_valid),
      .queue_regs_cmpl               (queue_regs_cmpl),
      .queue_regs_desc_count         (queue_regs_desc_count),
      .queue_regs_cmpl_count         (queue_regs_cmpl_count),
      .queue_regs_halted             (queue_regs_halted),
      .queue_regs_cmpl_posted        (queue_regs_cmpl_posted),
      .queue_regs_job_active         (queue_regs_job_active),
      .regs_seq_table_write_valid    (regs_seq_table_write_valid),
      .regs_seq_table_write          (regs_seq_table_write),
      .regs_seq_table_read_valid     (regs_seq_table_read_valid),
      .regs_seq_table_read           (regs_seq_table_read),
      .seq_regs_table_read_data_valid(seq_regs_table_read_data_valid),
      .seq_regs_table_read_data      (seq_regs_table_read_data),
      .regs_seq_watchdog             (regs_seq_watchdog),
      .regs_hist_read_valid          (regs_hist_read_valid),
      .regs_hist_read_addr           (regs_hist_read_addr),
      .hist_regs_read_ready          (hist_regs_read_ready),
      .hist_regs_read_data_valid     (hist_regs_read_data_valid),
      .hist_regs_read_data           (hist_regs_read_data),
      .regs_hist_release             (regs_hist_release),
      .hist_regs_set_state           (hist_regs_set_state),
      .hist_regs_saturated           (hist_regs_saturated),
      .llr_regs_result               (llr_regs_result),
      .sweep_regs_busy               (sweep_regs_busy),
      .seq_regs_busy                 (seq_regs_busy),
      .dlt_regs_busy                 (dlt_regs_busy),
      .hist_regs_busy                (hist_regs_busy),
      .llr_regs_busy                 (llr_regs_busy),
      .wr_regs_busy                  (wr_regs_busy),
      .fetch_regs_busy               (fetch_regs_busy),
      .sweep_regs_page_done          (sweep_regs_page_done),
      .dlt_regs_read_done            (dlt_regs_read_done),
      .dlt_regs_stray_beat           (dlt_regs_stray_beat),
      .dlt_regs_stall                (dlt_regs_stall),
      .seq_regs_dout_hold            (seq_regs_dout_hold),
      .seq_regs_restore_pending      (seq_regs_restore_pending),
      .regs_seq_restore_discard      (regs_seq_restore_discard)
  );

  ryg_job_queue u_queue (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_queue_push       (regs_queue_push),
      .regs_queue_desc       (regs_queue_desc),
      .regs_queue_pop        (regs_queue_pop),
      .regs_queue_resume     (regs_queue_resume),
      .regs_engine_abort     (regs_engine_abort),
      .queue_regs_full       (queue_regs_full),
      .queue_regs_cmpl_valid (queue_regs_cmpl_valid),
      .queue_regs_cmpl       (queue_regs_cmpl),
      .queue_regs_desc_count (queue_regs_desc_count),
      .queue_sweep_job_live  (queue_sweep_job_live),
      .queue_regs_cmpl_count (queue_regs_cmpl_count),
      .queue_regs_halted     (queue_regs_halted),
      .queue_regs_cmpl_posted(queue_regs_cmpl_posted),
      .queue_regs_job_active (queue_regs_job_active),
      .queue_wr_job_active   (queue_wr_job_active),
      .queue_sweep_job_valid (queue_sweep_job_valid),
      .queue_sweep_job       (queue_sweep_job),
      .sweep_queue_job_ready (sweep_queue_job_ready),
      .sweep_queue_halt      (sweep_queue_halt),
      .wr_queue_cmpl_valid   (wr_queue_cmpl_valid),
      .wr_queue_cmpl         (wr_queue_cmpl)
  );

  // ---------------------------------------------------------------------------
  // Sweep controller
  // ---------------------------------------------------------------------------
  ryg_sweep_ctrl u_sweep (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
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
  // Command sequencer
  // ---------------------------------------------------------------------------
  ryg_cmd_seq u_seq (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .regs_seq_table_write_valid    (regs_seq_table_write_valid),
      .regs_seq_table_write          (regs_seq_table_write),
      .regs_seq_table_read_valid     (regs_seq_table_read_valid),
      .regs_seq_table_read           (regs_seq_table_read),
      .seq_regs_table_read_data_valid(seq_regs_table_read_data_valid),
      .seq_regs_table_read_data      (seq_regs_table_read_data),
      .regs_seq_watchdog             (regs_seq_watchdog),
      .sweep_seq_req_valid           (sweep_seq_req_valid),
      .sweep_seq_req                 (sweep_seq_req),
      .seq_sweep_req_ready           (seq_sweep_req_ready),
      .seq_sweep_idle                (seq_sweep_idle),
      .seq_sweep_timeout             (seq_sweep_timeout),
      .seq_sweep_restore_timeout     (seq_sweep_restore_timeout),
      .sweep_seq_level_select        (sweep_seq_level_select),
      .seq_sweep_level_entry         (seq_sweep_level_entry),
      .sweep_unit_stop               (sweep_seq_stop),
      .phy_cmd_valid                 (phy_cmd_valid),
      .phy_cmd_ready                 (phy_cmd_ready),
      .phy_cmd_entry                 (phy_cmd_entry),
      .phy_flush                     (phy_flush),
      .dlt_seq_credit                (dlt_seq_credit),
      .seq_dlt_dout_start            (seq_dlt_dout_start),
      .seq_dlt_ctx                   (seq_dlt_ctx),
      .dlt_seq_burst_busy            (dlt_seq_burst_busy),
      .dlt_seq_beat                  (dlt_seq_beat),
      .seq_regs_busy                 (seq_regs_busy),
      .seq_regs_dout_hold            (seq_regs_dout_hold),
      .seq_regs_restore_pending      (seq_regs_restore_pending),
      .regs_seq_restore_discard      (regs_seq_restore_discard)
  );

  // ---------------------------------------------------------------------------
  // Page delta engine
  // ---------------------------------------------------------------------------
  ryg_delta_engine u_delta (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .phy_data_valid              (phy_data_valid),
      .phy_data_ready              (phy_data_ready),
      .phy_data                    (phy_data),
      .phy_data_last               (phy_data_last),
      .seq_dlt_dout_start          (seq_dlt_dout_start),
      .seq_dlt_ctx                 (seq_dlt_ctx),
      .dlt_seq_credit              (dlt_seq_credit),
      .dlt_seq_burst_busy          (dlt_seq_burst_busy),
      .dlt_seq_beat                (dlt_seq_beat),
      .sweep_unit_stop             (sweep_unit_stop),
      .dlt_sweep_read_done         (dlt_sweep_read_done),
      .dlt_sweep_conducting        (dlt_sweep_conducting),
      .dlt_sweep_length_error      (dlt_sweep_length_error),
      .dlt_sweep_idle              (dlt_sweep_idle),
      .dlt_hist_update_valid       (dlt_hist_update_valid),
      .hist_dlt_update_ready       (hist_dlt_update_ready),
      .dlt_hist_update             (dlt_hist_update),
      .hist_dlt_set_ready          (hist_dlt_set_ready),
      .dlt_wr_record_valid         (dlt_wr_record_valid),
      .wr_dlt_record_ready         (wr_dlt_record_ready),
      .dlt_wr_record               (dlt_wr_record),
      .dlt_wr_window_valid         (dlt_wr_window_valid),
      .wr_dlt_window_ready         (wr_dlt_window_ready),
      .dlt_wr_window_buffer        (dlt_wr_window_buffer),
      .dlt_wr_window_addr          (dlt_wr_window_addr),
      .wr_dlt_window_done          (wr_dlt_window_done),
      .wr_dlt_window_read_valid    (wr_dlt_window_read_valid),
      .wr_dlt_window_read_buffer   (wr_dlt_window_read_buffer),
      .wr_dlt_window_read_addr     (wr_dlt_window_read_addr),
      .dlt_wr_window_read_data     (dlt_wr_window_read_data),
      .fetch_dlt_map_ready         (fetch_dlt_map_ready),
      .dlt_fetch_class_read_valid  (dlt_fetch_class_read_valid),
      .dlt_fetch_class_read_buffer (dlt_fetch_class_read_buffer),
      .dlt_fetch_class_read_addr   (dlt_fetch_class_read_addr),
      .fetch_dlt_class_read_data   (fetch_dlt_class_read_data),
      .dlt_fetch_map_release       (dlt_fetch_map_release),
      .dlt_fetch_map_release_buffer(dlt_fetch_map_release_buffer),
      .dlt_regs_busy               (dlt_regs_busy),
      .dlt_regs_read_done          (dlt_regs_read_done),
      .dlt_regs_stray_beat         (dlt_regs_stray_beat),
      .dlt_regs_stall              (dlt_regs_stall)
  );

  // ---------------------------------------------------------------------------
  // Histogram RAM
  // ---------------------------------------------------------------------------
  ryg_hist_ram u_hist (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .sweep_unit_stop          (sweep_unit_stop),
      .regs_engine_abort        (regs_engine_abort),
      .sweep_hist_acquire       (sweep_hist_acquire),
      .sweep_hist_hold          (sweep_hist_hold),
      .hist_sweep_set_ready     (hist_sweep_set_ready),
      .hist_sweep_set_index     (hist_sweep_set_index),
      .hist_sweep_set_owned     (hist_sweep_set_owned),
      .sweep_hist_drain         (sweep_hist_drain),
      .hist_sweep_update_idle   (hist_sweep_update_idle),
      .hist_sweep_saturated     (hist_sweep_saturated),
      .dlt_hist_update_valid    (dlt_hist_update_valid),
      .hist_dlt_update_ready    (hist_dlt_update_ready),
      .dlt_hist_update          (dlt_hist_update),
      .hist_dlt_set_ready       (hist_dlt_set_ready),
      .llr_hist_read_valid      (llr_hist_read_valid),
      .hist_llr_read_ready      (hist_llr_read_ready),
      .llr_hist_read_bin        (llr_hist_read_bin),
      .hist_llr_read_data_valid (hist_llr_read_data_valid),
      .hist_llr_read_data       (hist_llr_read_data),
      .wr_hist_read_valid       (wr_hist_read_valid),
      .hist_wr_read_ready       (hist_wr_read_ready),
      .wr_hist_read_bin         (wr_hist_read_bin),
      .hist_wr_read_data_valid  (hist_wr_read_data_valid),
      .hist_wr_read_data        (hist_wr_read_data),
      .wr_hist_release          (wr_hist_release),
      .regs_hist_read_valid     (regs_hist_read_valid),
      .regs_hist_read_addr      (regs_hist_read_addr),
      .hist_regs_read_ready     (hist_regs_read_ready),
      .hist_regs_read_data_valid(hist_regs_read_data_valid),
      .hist_regs_read_data      (hist_regs_read_data),
      .regs_hist_release        (regs_hist_release),
      .hist_regs_set_state      (hist_regs_set_state),
      .hist_regs_saturated      (hist_regs_saturated),
      .hist_regs_busy           (hist_regs_busy)
  );

  // ---------------------------------------------------------------------------
  // LLR and valley unit
  // ---------------------------------------------------------------------------
  ryg_llr_valley u_llr (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .sweep_unit_stop         (sweep_unit_stop),
      .sweep_llr_start         (sweep_llr_start),
      .sweep_llr_req           (sweep_llr_req),
      .llr_sweep_done          (llr_sweep_done),
      .llr_hist_read_valid     (llr_hist_read_valid),
      .hist_llr_read_ready     (hist_llr_read_ready),
      .llr_hist_read_bin       (llr_hist_read_bin),
      .hist_llr_read_data_valid(hist_llr_read_data_valid),
      .hist_llr_read_data      (hist_llr_read_data),
      .llr_wr_result           (llr_wr_result),
      .llr_regs_result         (llr_regs_result),
      .llr_regs_busy           (llr_regs_busy)
  );

  // ---------------------------------------------------------------------------
  // Reference map fetch and class map
  // ---------------------------------------------------------------------------
  ryg_ref_fetch u_fetch (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .sweep_unit_stop             (sweep_unit_stop),
      .sweep_fetch_req_valid       (sweep_fetch_req_valid),
      .fetch_sweep_req_ready       (fetch_sweep_req_ready),
      .sweep_fetch_req             (sweep_fetch_req),
      .fetch_sweep_error           (fetch_sweep_error),
      .fetch_dlt_map_ready         (fetch_dlt_map_ready),
      .dlt_fetch_class_read_valid  (dlt_fetch_class_read_valid),
      .dlt_fetch_class_read_buffer (dlt_fetch_class_read_buffer),
      .dlt_fetch_class_read_addr   (dlt_fetch_class_read_addr),
      .fetch_dlt_class_read_data   (fetch_dlt_class_read_data),
      .dlt_fetch_map_release       (dlt_fetch_map_release),
      .dlt_fetch_map_release_buffer(dlt_fetch_map_release_buffer),
      .axi_arid                    (axi_arid),
      .axi_araddr                  (axi_araddr),
      .axi_arlen                   (axi_arlen),
      .axi_arsize                  (axi_arsize),
      .axi_arburst                 (axi_arburst),
      .axi_arcache                 (axi_arcache),
      .axi_arprot                  (axi_arprot),
      .axi_arvalid                 (axi_arvalid),
      .axi_arready                 (axi_arready),
      .axi_rid                     (axi_rid),
      .axi_rdata                   (axi_rdata),
      .axi_rresp                   (axi_rresp),
      .axi_rlast                   (axi_rlast),
      .axi_rvalid                  (axi_rvalid),
      .axi_rready                  (axi_rready),
      .fetch_regs_busy             (fetch_regs_busy)
  );

  // ---------------------------------------------------------------------------
  // AXI4 result writer
  // ---------------------------------------------------------------------------
  ryg_result_writer u_writer (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .regs_engine_abort        (regs_engine_abort),
      .queue_wr_job_active      (queue_wr_job_active),
      .dlt_wr_record_valid      (dlt_wr_record_valid),
      .wr_dlt_record_ready      (wr_dlt_record_ready),
      .dlt_wr_record            (dlt_wr_record),
      .dlt_wr_window_valid      (dlt_wr_window_valid),
      .wr_dlt_window_ready      (wr_dlt_window_ready),
      .dlt_wr_window_buffer     (dlt_wr_window_buffer),
      .dlt_wr_window_addr       (dlt_wr_window_addr),
      .wr_dlt_window_done       (wr_dlt_window_done),
      .wr_dlt_window_read_valid (wr_dlt_window_read_valid),
      .wr_dlt_window_read_buffer(wr_dlt_window_read_buffer),
      .wr_dlt_window_read_addr  (wr_dlt_window_read_addr),
      .dlt_wr_window_read_data  (dlt_wr_window_read_data),
      .sweep_wr_page_valid      (sweep_wr_page_valid),
      .wr_sweep_page_ready      (wr_sweep_page_ready),
      .sweep_wr_page            (sweep_wr_page),
      .sweep_wr_job_valid       (sweep_wr_job_valid),
      .wr_sweep_job_ready       (wr_sweep_job_ready),
      .sweep_wr_job             (sweep_wr_job),
      .llr_wr_result            (llr_wr_result),
      .wr_hist_read_valid       (wr_hist_read_valid),
      .hist_wr_read_ready       (hist_wr_read_ready),
      .wr_hist_read_bin         (wr_hist_read_bin),
      .hist_wr_read_data_valid  (hist_wr_read_data_valid),
      .hist_wr_read_data        (hist_wr_read_data),
      .wr_hist_release          (wr_hist_release),
      .wr_queue_cmpl_valid      (wr_queue_cmpl_valid),
      .wr_queue_cmpl            (wr_queue_cmpl),
      .axi_awid                 (axi_awid),
      .axi_awaddr               (axi_awaddr),
      .axi_awlen                (axi_awlen),
      .axi_awsize               (axi_awsize),
      .axi_awburst              (axi_awburst),
      .axi_awcache              (axi_awcache),
      .axi_awprot               (axi_awprot),
      .axi_awvalid              (axi_awvalid),
      .axi_awready              (axi_awready),
      .axi_wdata                (axi_wdata),
      .axi_wstrb                (axi_wstrb),
      .axi_wlast                (axi_wlast),
      .axi_wvalid               (axi_wvalid),
      .axi_wready               (axi_wready),
      .axi_bid                  (axi_bid),
      .axi_bresp                (axi_bresp),
      .axi_bvalid               (axi_bvalid),
      .axi_bready               (axi_bready),
      .wr_regs_busy             (wr_regs_busy)
  );

endmodule
