// =============================================================================
// ryg_rrs_top.sv
// Soft-read and read-retry sequencer, top level
// =============================================================================

module ryg_rrs_top
  import ryg_pkg::ApbAddrBits;
  import ryg_pkg::ApbDataBits;
  import ryg_pkg::BeatBits;
  import ryg_pkg::LevelBits;
  import ryg_pkg::LevelEntries;
  import ryg_pkg::ModeCount;
  import ryg_pkg::TemplateIndexBits;
  import ryg_pkg::phy_entry_t;
  import ryg_pkg::level_entry_t;
  import ryg_rrs_pkg::*;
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

    // Requests
    input  logic     req_valid,
    output logic     req_ready,
    input  rrs_req_t req_desc,

    // Completions
    output logic      cmp_valid,
    input  logic      cmp_ready,
    output rrs_cmpl_t cmp_entry,

    // Channel LLRs to the decoder
    output logic                   llr_valid,
    output logic [LlrBeatBits-1:0] llr_data,
    output logic                   llr_last,
    output logic                   llr_aborted,
    output logic [    TagBits-1:0] llr_tag,
    input  logic                   llr_credit,
    output logic                   llr_link_up,

    // Verdicts from the decoder
    input  logic                vrd_valid,
    output logic                vrd_ready,
    input  logic [ TagBits-1:0] vrd_tag,
    input  logic                vrd_pass,
    input  logic [InfoBits-1:0] vrd_info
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
  // Configuration and tables
  rrs_cfg_t                                                regs_cfg;
  level_entry_t     [     LevelEntries-1:0]                regs_level_table;
  rrs_mode_entry_t  [        ModeCount-1:0]                regs_mode_table;
  rrs_page_type_t   [    PageTypeCount-1:0]                regs_page_types;
  logic             [       GroupCount-1:0][ StepBits-1:0] regs_history;
  rrs_llr_cfg_t     [    LlrTableCount-1:0]                regs_llr_cfg;
  rrs_llr_scaled_t  [    LlrTableCount-1:0]                regs_llr_scaled;
  logic                                                    regs_sched_abort;
  logic                                                    regs_sched_restore;

  // Level tables read by the level unit
  logic             [        GroupBits-1:0]                levels_regs_group;
  logic             [         StepBits-1:0]                levels_regs_step;
  logic             [       ModeLevels-1:0][LevelBits-1:0] regs_levels_tracked;
  logic             [       ModeLevels-1:0][LevelBits-1:0] regs_levels_retry;

  // Template table read by the command walker
  logic             [TemplateIndexBits-1:0]                cmd_regs_tpl_index;
  logic             [                 15:0]                regs_cmd_tpl_entry;

  // Intake and scheduler
  logic                                                    intake_sched_start_valid;
  rrs_start_t                                              intake_sched_start;
  logic             [         CtxCount-1:0]                sched_intake_done;
  rrs_ctx_result_t  [         CtxCount-1:0]                sched_intake_result;
  logic                                                    sched_intake_hold;
  logic                                                    sched_regs_history_write;
  logic             [        GroupBits-1:0]                sched_regs_history_group;
  logic             [         StepBits-1:0]                sched_regs_history_step;

  // Scheduler, level unit and command walker
  logic                                                    sched_levels_op_valid;
  logic                                                    levels_sched_op_ready;
  rrs_op_t                                                 sched_levels_op;
  logic             [         DieCount-1:0]                sched_levels_invalidate;
  logic                                                    levels_cmd_job_valid;
  logic                                                    cmd_levels_job_ready;
  rrs_job_t                                                levels_cmd_job;
  logic                                                    sched_cmd_flush;
  logic                                                    cmd_sched_op_done_valid;
  rrs_op_done_t                                            cmd_sched_op_done;
  logic                                                    cmd_sched_timeout_valid;
  rrs_timeout_t                                            cmd_sched_timeout;

  // Command walker and data path
  logic                                                    cmd_data_dout_valid;
  logic                                                    data_cmd_dout_pop;
  rrs_dout_t                                               cmd_data_dout;
  logic                                                    cmd_data_flush;

  // Data path reports
  logic                                                    data_sched_poll_valid;
  rrs_poll_result_t                                        data_sched_poll;
  logic                                                    data_sched_burst_end_valid;
  rrs_burst_end_t                                          data_sched_burst_end;
  logic                                                    data_sched_first_beat_valid;
  logic             [          CtxBits-1:0]                data_sched_first_beat_ctx;

  // Data path and soft buffers
  logic                                                    data_soft_start_valid;
  rrs_soft_start_t                                         data_soft_start;
  logic                                                    data_soft_beat_valid;
  logic             [         BeatBits-1:0]                data_soft_beat;
  logic                                                    soft_data_state_valid;
  logic             [     SoftBeatBits-1:0]                soft_data_state;

  // Status and events
  rrs_status_t                                             sched_regs_status;
  rrs_events_t                                             intake_regs_events;
  rrs_events_t                                             sched_regs_events;
  rrs_events_t                                             data_regs_events;

  // ---------------------------------------------------------------------------
  // Registers and tables
  // ---------------------------------------------------------------------------
  ryg_rrs_regs u_regs (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .regs_cfg                (regs_cfg),
      .regs_level_table        (regs_level_table),
      .regs_mode_table         (regs_mode_table),
      .regs_page_types         (regs_page_types),
      .regs_history            (regs_history),
      .regs_llr_cfg            (regs_llr_cfg),
      .regs_llr_scaled         (regs_llr_scaled),
      .regs_sched_abort        (regs_sched_abort),
      .regs_sched_restore      (regs_sched_restore),
      .levels_regs_group       (levels_regs_group),
      .levels_regs_step        (levels_regs_step),
      .regs_levels_tracked     (regs_levels_tracked),
      .regs_levels_retry       (regs_levels_retry),
      .cmd_regs_tpl_index      (cmd_regs_tpl_index),
      .regs_cmd_tpl_entry      (regs_cmd_tpl_entry),
      .sched_regs_history_write(sched_regs_history_write),
      .sched_regs_history_group(sched_regs_history_group),
      .sched_regs_history_step (sched_regs_history_step),
      .sched_regs_status       (sched_regs_status),
      .intake_regs_events      (intake_regs_events),
      .sched_regs_events       (sched_regs_events),
      .data_regs_events        (data_regs_events)
  );

  // ---------------------------------------------------------------------------
  // Requests and completions
  // ---------------------------------------------------------------------------
  ryg_rrs_intake u_intake (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .req_valid               (req_valid),
      .req_ready               (req_ready),
      .req_desc                (req_desc),
      .cmp_valid               (cmp_valid),
      .cmp_ready               (cmp_ready),
      .cmp_entry               (cmp_entry),
      .regs_cfg                (regs_cfg),
      .regs_level_table        (regs_level_table),
      .regs_page_types         (regs_page_types),
      .regs_history            (regs_history),
      .regs_llr_cfg            (regs_llr_cfg),
      .sched_intake_hold       (sched_intake_hold),
      .intake_sched_start_valid(intake_sched_start_valid),
      .intake_sched_start      (intake_sched_start),
      .sched_intake_done       (sched_intake_done),
      .sched_intake_result     (sched_intake_result),
      .intake_regs_events      (intake_regs_events)
  );

  // ---------------------------------------------------------------------------
  // Context scheduler
  // ---------------------------------------------------------------------------
  ryg_rrs_sched u_sched (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .regs_cfg                   (regs_cfg),
      .regs_sched_abort           (regs_sched_abort),
      .regs_sched_restore         (regs_sched_restore),
      .intake_sched_start_valid   (intake_sched_start_valid),
      .intake_sched_start         (intake_sched_start),
      .sched_intake_done          (sched_intake_done),
      .sched_intake_result        (sched_intake_result),
      .sched_intake_hold          (sched_intake_hold),
      .sched_regs_history_write   (sched_regs_history_write),
      .sched_regs_history_group   (sched_regs_history_group),
      .sched_regs_history_step    (sched_regs_history_step),
      .sched_levels_op_valid      (sched_levels_op_valid),
      .levels_sched_op_ready      (levels_sched_op_ready),
      .sched_levels_op            (sched_levels_op),
      .sched_levels_invalidate    (sched_levels_invalidate),
      .sched_cmd_flush            (sched_cmd_flush),
      .cmd_sched_op_done_valid    (cmd_sched_op_done_valid),
      .cmd_sched_op_done          (cmd_sched_op_done),
      .cmd_sched_timeout_valid    (cmd_sched_timeout_valid),
      .cmd_sched_timeout          (cmd_sched_timeout),
      .data_sched_poll_valid      (data_sched_poll_valid),
      .data_sched_poll            (data_sched_poll),
      .data_sched_burst_end_valid (data_sched_burst_end_valid),
      .data_sched_burst_end       (data_sched_burst_end),
      .data_sched_first_beat_valid(data_sched_first_beat_valid),
      .data_sched_first_beat_ctx  (data_sched_first_beat_ctx),
      .llr_valid                  (llr_valid),
      .llr_last                   (llr_last),
      .llr_tag                    (llr_tag),
      .llr_credit                 (llr_credit),
      .vrd_valid                  (vrd_valid),
      .vrd_ready                  (vrd_ready),
      .vrd_tag                    (vrd_tag),
      .vrd_pass                   (vrd_pass),
      .vrd_info                   (vrd_info),
      .sched_regs_status          (sched_regs_status),
      .sched_regs_events          (sched_regs_events)
  );

  // ---------------------------------------------------------------------------
  // Level unit
  // ---------------------------------------------------------------------------
  ryg_rrs_levels u_levels (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_cfg               (regs_cfg),
      .regs_level_table       (regs_level_table),
      .regs_mode_table        (regs_mode_table),
      .levels_regs_group      (levels_regs_group),
      .levels_regs_step       (levels_regs_step),
      .regs_levels_tracked    (regs_levels_tracked),
      .regs_levels_retry      (regs_levels_retry),
      .sched_levels_op_valid  (sched_levels_op_valid),
      .levels_sched_op_ready  (levels_sched_op_ready),
      .sched_levels_op        (sched_levels_op),
      .sched_levels_invalidate(sched_levels_invalidate),
      .cmd_data_flush         (cmd_data_flush),
      .levels_cmd_job_valid   (levels_cmd_job_valid),
      .cmd_levels_job_ready   (cmd_levels_job_ready),
      .levels_cmd_job         (levels_cmd_job)
  );

  // ---------------------------------------------------------------------------
  // Command walker
  // ---------------------------------------------------------------------------
  ryg_rrs_cmd u_cmd (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .regs_cfg               (regs_cfg),
      .regs_level_table       (regs_level_table),
      .cmd_regs_tpl_index     (cmd_regs_tpl_index),
      .regs_cmd_tpl_entry     (regs_cmd_tpl_entry),
      .levels_cmd_job_valid   (levels_cmd_job_valid),
      .cmd_levels_job_ready   (cmd_levels_job_ready),
      .levels_cmd_job         (levels_cmd_job),
      .sched_cmd_flush        (sched_cmd_flush),
      .cmd_sched_op_done_valid(cmd_sched_op_done_valid),
      .cmd_sched_op_done      (cmd_sched_op_done),
      .cmd_sched_timeout_valid(cmd_sched_timeout_valid),
      .cmd_sched_timeout      (cmd_sched_timeout),
      .phy_cmd_valid          (phy_cmd_valid),
      .phy_cmd_ready          (phy_cmd_ready),
      .phy_cmd_entry          (phy_cmd_entry),
      .phy_flush              (phy_flush),
      .phy_data_valid         (phy_data_valid),
      .cmd_data_dout_valid    (cmd_data_dout_valid),
      .data_cmd_dout_pop      (data_cmd_dout_pop),
      .cmd_data_dout          (cmd_data_dout),
      .cmd_data_flush         (cmd_data_flush)
  );

  // ---------------------------------------------------------------------------
  // Read data path
  // ---------------------------------------------------------------------------
  ryg_rrs_data u_data (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .regs_cfg                   (regs_cfg),
      .regs_llr_scaled            (regs_llr_scaled),
      .phy_data_valid             (phy_data_valid),
      .phy_data_ready             (phy_data_ready),
      .phy_data                   (phy_data),
      .phy_data_last              (phy_data_last),
      .cmd_data_dout_valid        (cmd_data_dout_valid),
      .data_cmd_dout_pop          (data_cmd_dout_pop),
      .cmd_data_dout              (cmd_data_dout),
      .cmd_data_flush             (cmd_data_flush),
      .data_sched_poll_valid      (data_sched_poll_valid),
      .data_sched_poll            (data_sched_poll),
      .data_sched_burst_end_valid (data_sched_burst_end_valid),
      .data_sched_burst_end       (data_sched_burst_end),
      .data_sched_first_beat_valid(data_sched_first_beat_valid),
      .data_sched_first_beat_ctx  (data_sched_first_beat_ctx),
      .data_soft_start_valid      (data_soft_start_valid),
      .data_soft_start            (data_soft_start),
      .data_soft_beat_valid       (data_soft_beat_valid),
      .data_soft_beat             (data_soft_beat),
      .soft_data_state_valid      (soft_data_state_valid),
      .soft_data_state            (soft_data_state),
      .llr_valid                  (llr_valid),
      .llr_data                   (llr_data),
      .llr_last                   (llr_last),
      .llr_aborted                (llr_aborted),
      .llr_tag                    (llr_tag),
      .llr_link_up                (llr_link_up),
      .data_regs_events           (data_regs_events)
  );

  // ---------------------------------------------------------------------------
  // Soft buffers
  // ---------------------------------------------------------------------------
  ryg_rrs_soft_buf u_soft_buf (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .data_soft_start_valid(data_soft_start_valid),
      .data_soft_start      (data_soft_start),
      .data_soft_beat_valid (data_soft_beat_valid),
      .data_soft_beat       (data_soft_beat),
      .cmd_data_flush       (cmd_data_flush),
      .soft_data_state_valid(soft_data_state_valid),
      .soft_data_state      (soft_data_state)
  );

endmodule
