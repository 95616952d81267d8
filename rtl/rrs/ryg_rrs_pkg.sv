// =============================================================================
// ryg_rrs_pkg.sv
// Shared widths, encodings and structs of the sequencer
// =============================================================================

package ryg_rrs_pkg;

  import ryg_pkg::BeatBits;
  import ryg_pkg::LevelBits;
  import ryg_pkg::TargetBits;
  import ryg_pkg::RowBits;
  import ryg_pkg::ColumnBits;
  import ryg_pkg::TemplateIndexBits;
  import ryg_pkg::TemplateArgBits;
  import ryg_pkg::LevelEntries;
  import ryg_pkg::LevelEntryBits;
  import ryg_pkg::ModeCount;
  import ryg_pkg::SoftStepBits;
  import ryg_pkg::LlrBits;
  import ryg_pkg::cell_mode_e;
  import ryg_pkg::level_entry_t;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned CtxCount = 8;
  localparam int unsigned CtxBits = 3;
  localparam int unsigned DieCount = 4;
  localparam int unsigned DieBits = TargetBits;
  localparam int unsigned TagCount = 16;
  localparam int unsigned TagBits = 4;
  localparam int unsigned CreditMax = 8;
  localparam int unsigned CreditBits = 4;
  localparam int unsigned BufferCount = 2;

  localparam int unsigned ReqTagBits = 8;
  localparam int unsigned CwBeatsMax = 640;
  localparam int unsigned CwBeatBits = 10;
  localparam int unsigned PageTypeCount = 16;
  localparam int unsigned PageTypeBits = 4;
  localparam int unsigned GroupCount = 16;
  localparam int unsigned GroupBits = 4;
  localparam int unsigned LlrTableCount = 4;
  localparam int unsigned LlrTableBits = 2;
  localparam int unsigned ModeLevels = 15;
  localparam int unsigned ModeLevelBits = 4;
  localparam int unsigned RetryStepsMax = 32;
  localparam int unsigned StepBits = 5;
  localparam int unsigned StepCountBits = 6;
  localparam int unsigned HardLimitBits = 6;
  localparam int unsigned AttemptBits = 6;
  localparam int unsigned InfoBits = 16;

  localparam int unsigned SoftReads = 7;
  localparam int unsigned SoftIndexBits = 3;
  localparam int unsigned SoftCentre = 3;
  localparam int unsigned SoftStateBits = 4;
  localparam int unsigned SoftBeatBits = BeatBits * SoftStateBits;
  localparam int unsigned SoftWordBits = 2 * SoftBeatBits;
  localparam int unsigned SoftWords = CwBeatsMax / 2;
  localparam int unsigned SoftRamDepth = 512;
  localparam int unsigned SoftAddrBits = 9;
  localparam int unsigned SoftDeltas = 7;
  localparam int unsigned SoftLatency = 4;

  localparam int unsigned ChanLlrBits = 5;
  localparam int unsigned ChanLlrMax = 15;
  localparam int unsigned LlrBeatBits = BeatBits * ChanLlrBits;
  localparam int unsigned LlrScaleBits = 4;
  localparam int unsigned RegionCount = 8;

  localparam int unsigned TimerBits = 16;
  localparam int unsigned VerdictTimerBits = 24;
  localparam int unsigned CounterBits = 32;

  // Offset arithmetic wide enough for tracked + retry + three soft steps
  localparam int unsigned OffsetSumBits = 12;

  // Level table entries of the cell modes, as in the RLS
  localparam int unsigned MlcBase = 1;
  localparam int unsigned TlcBase = 4;
  localparam int unsigned QlcBase = 11;
  localparam int unsigned MlcLevels = 3;
  localparam int unsigned TlcLevels = 7;

  function automatic int unsigned mode_base(input cell_mode_e mode);
    case (mode)
      ryg_pkg::ModeSlc: return 0;
      ryg_pkg::ModeMlc: return MlcBase;
      ryg_pkg::ModeTlc: return TlcBase;
      default:          return QlcBase;
    endcase
  endfunction

  function automatic logic [ModeLevelBits-1:0] mode_level_count(input cell_mode_e mode);
    case (mode)
      ryg_pkg::ModeSlc: return ModeLevelBits'(1);
      ryg_pkg::ModeMlc: return ModeLevelBits'(MlcLevels);
      ryg_pkg::ModeTlc: return ModeLevelBits'(TlcLevels);
      default:          return ModeLevelBits'(ModeLevels);
    endcase
  endfunction

  function automatic logic [ModeLevels-1:0] mode_levels(input cell_mode_e mode);
    case (mode)
      ryg_pkg::ModeSlc: return ModeLevels'(1);
      ryg_pkg::ModeMlc: return ModeLevels'((1 << MlcLevels) - 1);
      ryg_pkg::ModeTlc: return ModeLevels'((1 << TlcLevels) - 1);
      default:          return '1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    RrsOk             = 4'd0,
    RrsInvalid        = 4'd1,
    RrsUncorrectable  = 4'd2,
    RrsSoftRange      = 4'd3,
    RrsAborted        = 4'd4,
    RrsPhyTimeout     = 4'd5,
    RrsPhyLength      = 4'd6,
    RrsStatusFail     = 4'd7,
    RrsDieTimeout     = 4'd8,
    RrsVerdictTimeout = 4'd9
  } rrs_status_e;

  // Template kinds: the RLS codes, plus DIN_LEVEL
  typedef enum logic [3:0] {
    RtEnd       = 4'd0,
    RtCmd       = 4'd1,
    RtAddr      = 4'd2,
    RtAddrCol   = 4'd3,
    RtAddrRow   = 4'd4,
    RtDin       = 4'd5,
    RtDinOffset = 4'd6,
    RtWait      = 4'd7,
    RtWaitRb    = 4'd8,
    RtTiming    = 4'd9,
    RtDout      = 4'd10,
    RtDinLevel  = 4'd11
  } rrs_tpl_kind_e;

  // Channel operations picked by the scheduler
  typedef enum logic [1:0] {
    OpRead    = 2'd0,
    OpPoll    = 2'd1,
    OpDataOut = 2'd2,
    OpRestore = 2'd3
  } rrs_op_kind_e;

  // Template jobs walked by the command unit
  typedef enum logic [1:0] {
    JobLevel   = 2'd0,
    JobRead    = 2'd1,
    JobPoll    = 2'd2,
    JobDataOut = 2'd3
  } rrs_job_kind_e;

  // What the data path does with a burst
  typedef enum logic [2:0] {
    DoutPoll      = 3'd0,
    DoutHard      = 3'd1,
    DoutSoftFirst = 3'd2,
    DoutSoftMid   = 3'd3,
    DoutSoftLast  = 3'd4
  } rrs_dout_kind_e;

  // Soft-buffer operation of one burst
  typedef enum logic [1:0] {
    SoftInit   = 2'd0,
    SoftUpdate = 2'd1,
    SoftFinal  = 2'd2
  } rrs_soft_op_e;

  // Soft read order, by position in the attempt: 3, 2, 4, 1, 5, 0, 6
  localparam logic [SoftReads-1:0][SoftIndexBits-1:0] SoftOrder = {
    3'd6, 3'd0, 3'd5, 3'd1, 3'd4, 3'd2, 3'd3
  };

  // Soft state of one cell: centre bit and signed difference count, with the
  // spare difference code marking a noisy cell
  typedef struct packed {
    logic       centre;
    logic [2:0] delta;
  } soft_state_t;

  localparam logic [2:0] SoftNoisy = 3'b100;

  // ---------------------------------------------------------------------------
  // Host streams
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     soft_enable;
    logic [HardLimitBits-1:0] hard_limit;
    logic [LlrTableBits-1:0]  llr_table;
    logic [GroupBits-1:0]     group;
    logic [PageTypeBits-1:0]  page_type;
    logic [CwBeatBits-1:0]    beats;
    logic [ColumnBits-1:0]    column;
    logic [RowBits-1:0]       row;
    logic [DieBits-1:0]       target;
    logic [ReqTagBits-1:0]    tag;
  } rrs_req_t;

  typedef struct packed {
    logic [InfoBits-1:0]    info;
    logic                   soft_started;
    logic [StepBits-1:0]    step;
    logic [AttemptBits-1:0] attempts;
    rrs_status_e            status;
    logic [ReqTagBits-1:0]  tag;
  } rrs_cmpl_t;

  typedef struct packed {
    logic [InfoBits-1:0] info;
    logic                pass;
    logic [TagBits-1:0]  tag;
  } rrs_verdict_t;

  // ---------------------------------------------------------------------------
  // Tables and configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TemplateIndexBits-1:0] dout_start;
    logic [TemplateIndexBits-1:0] read_start;
  } rrs_mode_entry_t;

  typedef struct packed {
    logic [ModeLevels-1:0] level_mask;
    cell_mode_e            mode;
  } rrs_page_type_t;

  typedef struct packed {
    logic [LlrScaleBits-1:0] scale;
    logic [SoftStepBits-1:0] soft_step;
  } rrs_llr_cfg_t;

  // Channel LLR that the centre bit is right, per difference count -3 to +3,
  // already scaled, rounded and clamped
  typedef logic [SoftDeltas-1:0][ChanLlrBits-1:0] rrs_llr_scaled_t;

  typedef struct packed {
    logic [DieBits-1:0]           die_last;
    logic                         history_enable;
    logic [StepCountBits-1:0]     retry_steps;
    logic [ModeCount-1:0]         restore_modes;
    logic [TemplateIndexBits-1:0] poll_start;
    logic [TimerBits-1:0]         watchdog;
    logic [TimerBits-1:0]         poll_delay;
    logic [TimerBits-1:0]         poll_interval;
    logic [TimerBits-1:0]         poll_limit;
    logic [VerdictTimerBits-1:0]  verdict_timeout;
    logic [7:0]                   ready_mask;
    logic [7:0]                   fail_mask;
    logic [ChanLlrBits-2:0]       hard_llr;
  } rrs_cfg_t;

  // ---------------------------------------------------------------------------
  // Intake to scheduler
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     soft_range_fail;
    logic [SoftStepBits-1:0]  soft_step;
    logic [StepBits-1:0]      history_step;
    logic                     soft_enable;
    logic [HardLimitBits-1:0] hard_limit;
    logic [LlrTableBits-1:0]  llr_table;
    logic [GroupBits-1:0]     group;
    cell_mode_e               mode;
    logic [ModeLevels-1:0]    level_mask;
    logic [CwBeatBits-1:0]    beats;
    logic [ColumnBits-1:0]    column;
    logic [RowBits-1:0]       row;
    logic [DieBits-1:0]       die;
    logic [CtxBits-1:0]       ctx;
  } rrs_start_t;

  // Completion fields of one context, held by the scheduler
  typedef struct packed {
    logic [InfoBits-1:0]    info;
    logic                   soft_started;
    logic [StepBits-1:0]    step;
    logic [AttemptBits-1:0] attempts;
    rrs_status_e            status;
  } rrs_ctx_result_t;

  // ---------------------------------------------------------------------------
  // Scheduler to level unit: one channel operation
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rrs_op_kind_e             kind;
    logic [CtxBits-1:0]       ctx;
    logic [DieBits-1:0]       die;
    logic [RowBits-1:0]       row;
    logic [ColumnBits-1:0]    column;
    logic [CwBeatBits-1:0]    beats;
    cell_mode_e               mode;
    logic [ModeLevels-1:0]    level_mask;
    logic [GroupBits-1:0]     group;
    logic [StepBits-1:0]      step;
    logic                     soft_read;
    logic [SoftIndexBits-1:0] soft_index;
    logic [SoftStepBits-1:0]  soft_step;
    rrs_dout_kind_e           dout_kind;
    logic                     buffer;
    logic [TagBits-1:0]       tag;
    logic [LlrTableBits-1:0]  llr_table;
  } rrs_op_t;

  // ---------------------------------------------------------------------------
  // Level unit to command walker: one template
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rrs_op_kind_e                         op;
    rrs_job_kind_e                        kind;
    logic                                 skip;
    logic                                 last;
    logic [TemplateIndexBits-1:0]         start;
    logic [CtxBits-1:0]                   ctx;
    logic [DieBits-1:0]                   die;
    logic [RowBits-1:0]                   row;
    logic [ColumnBits-1:0]                column;
    logic [CwBeatBits-1:0]                beats;
    cell_mode_e                           mode;
    logic [ModeLevelBits-1:0]             named_level;
    logic [ModeLevels-1:0][LevelBits-1:0] offsets;
    rrs_dout_kind_e                       dout_kind;
    logic [SoftIndexBits-1:0]             soft_index;
    logic                                 buffer;
    logic [TagBits-1:0]                   tag;
    logic [LlrTableBits-1:0]              llr_table;
  } rrs_job_t;

  // ---------------------------------------------------------------------------
  // Command walker to data path: one issued DOUT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rrs_dout_kind_e           kind;
    logic [SoftIndexBits-1:0] soft_index;
    logic [CtxBits-1:0]       ctx;
    logic [DieBits-1:0]       die;
    logic [CwBeatBits-1:0]    beats;
    logic                     buffer;
    logic [TagBits-1:0]       tag;
    logic [LlrTableBits-1:0]  llr_table;
  } rrs_dout_t;

  // ---------------------------------------------------------------------------
  // Command walker and data path reports to the scheduler
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rrs_op_kind_e       kind;
    logic [CtxBits-1:0] ctx;
    logic [DieBits-1:0] die;
  } rrs_op_done_t;

  typedef struct packed {
    logic               fail;
    logic               ready;
    logic [DieBits-1:0] die;
  } rrs_poll_result_t;

  typedef struct packed {
    logic               length_error;
    rrs_dout_kind_e     kind;
    logic [CtxBits-1:0] ctx;
    logic [DieBits-1:0] die;
  } rrs_burst_end_t;

  typedef struct packed {
    logic               burst;
    logic [CtxBits-1:0] ctx;
    logic [DieBits-1:0] die;
  } rrs_timeout_t;

  // ---------------------------------------------------------------------------
  // Data path to soft buffers
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rrs_soft_op_e             op;
    logic                     buffer;
    logic [SoftIndexBits-1:0] soft_index;
    logic [CwBeatBits-1:0]    beats;
  } rrs_soft_start_t;

  // ---------------------------------------------------------------------------
  // Status, events and commands
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   restore_failed;
    logic                   restore_busy;
    logic                   aborting;
    logic [BufferCount-1:0] buffers_taken;
    logic [TagCount-1:0]    tags_reserved;
    logic [CreditBits-1:0]  credits;
    logic [DieCount-1:0]    dies_unknown;
    logic [DieCount-1:0]    dies_owned;
    logic [CtxCount-1:0]    contexts_active;
  } rrs_status_t;

  typedef struct packed {
    logic accepted;
    logic completed;
    logic invalid;
    logic array_read;
    logic poll;
    logic retry;
    logic soft_attempt;
    logic delivery;
    logic verdict_pass;
    logic verdict_fail;
    logic verdict_stray;
    logic verdict_late;
    logic verdict_timeout;
    logic phy_error;
    logic die_timeout;
    logic stray_beat;
    logic abort_done;
    logic restore_done;
  } rrs_events_t;

endpackage
