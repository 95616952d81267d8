// =============================================================================
// ryg_pkg.sv
// Shared widths, encodings and structs of the block
// =============================================================================

package ryg_pkg;

  // ---------------------------------------------------------------------------
  // Widths and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BeatBits = 64;
  localparam int unsigned PageBeatsMax = 2560;
  localparam int unsigned BeatIndexBits = 12;
  localparam int unsigned PairIndexBits = 11;
  localparam int unsigned CellCountBits = 18;
  localparam int unsigned LevelBits = 8;
  localparam int unsigned LevelCountBits = 9;
  localparam int unsigned RepeatBits = 5;
  localparam int unsigned RepeatIndexBits = 4;
  localparam int unsigned ReadIndexBits = 13;
  localparam int unsigned TargetBits = 2;
  localparam int unsigned RowBits = 24;
  localparam int unsigned ColumnBits = 16;
  localparam int unsigned PageCountBits = 16;
  localparam int unsigned JobIdBits = 16;
  localparam int unsigned BisectTargetBits = 18;
  localparam int unsigned SoftStepBits = 8;

  localparam int unsigned ApbAddrBits = 16;
  localparam int unsigned ApbDataBits = 32;
  localparam int unsigned AxiAddrBits = 48;
  localparam int unsigned AxiDataBits = 64;
  localparam int unsigned AxiIdBits = 4;
  localparam int unsigned AxiLenBits = 8;
  localparam int unsigned AxiBurstMax = 16;

  localparam int unsigned BinCount = 256;
  localparam int unsigned BinBits = 32;
  localparam int unsigned BinAddrBits = 9;
  localparam int unsigned AboveBin = 256;
  localparam int unsigned BinMax = 32'hFFFF_FFFF;
  localparam int unsigned SetCount = 2;

  localparam int unsigned SumBits = 40;
  localparam int unsigned Log2FracBits = 16;
  localparam int unsigned Log2Bits = 6 + Log2FracBits;
  localparam int unsigned LlrBits = 16;
  localparam int unsigned LlrFracBits = 8;
  localparam int unsigned RegionCount = 8;
  localparam int unsigned SoftCount = 7;
  localparam int unsigned ValleyWidthCodeBits = 2;

  localparam int unsigned DescFifoDepth = 8;
  localparam int unsigned CmplFifoDepth = 16;

  localparam int unsigned TemplateDepth = 128;
  localparam int unsigned TemplateIndexBits = 7;
  localparam int unsigned TemplateArgBits = 12;
  localparam int unsigned LevelEntries = 26;
  localparam int unsigned LevelEntryBits = 5;
  localparam int unsigned ModeCount = 4;

  localparam int unsigned StateBits = 3;
  localparam int unsigned ClassBits = 2;
  localparam int unsigned PairCells = 2 * BeatBits;
  localparam int unsigned StateWordBits = PairCells * StateBits;
  localparam int unsigned ClassWordBits = PairCells * ClassBits;
  localparam int unsigned PageStatePairs = PageBeatsMax / 2;
  localparam int unsigned WindowBeats = 256;
  localparam int unsigned WindowAddrBits = 8;
  localparam int unsigned WindowRecBits = 10;
  localparam int unsigned WindowWordBits = BeatBits * WindowRecBits;
  localparam int unsigned WindowWordBeats = WindowRecBits;

  localparam int unsigned BisectLevelSlots = 9;

  // ---------------------------------------------------------------------------
  // Host memory layout, byte offsets from the descriptor's result base
  // ---------------------------------------------------------------------------
  localparam logic [AxiAddrBits-1:0] JobRecordOffset = 48'h0000;
  localparam logic [AxiAddrBits-1:0] HistDumpOffset = 48'h0100;
  localparam logic [AxiAddrBits-1:0] PageBlockOffset = 48'h1000;
  localparam int unsigned JobRecordBeats = 22;
  localparam int unsigned HistDumpBeats = BinCount + 1;
  localparam int unsigned ReadRecordBeats = 8;
  localparam int unsigned PageRecordBeats = 8;
  localparam int unsigned WindowDumpBeats = WindowBeats * WindowWordBeats;
  localparam int unsigned WindowDumpBytes = WindowDumpBeats * 8;
  localparam int unsigned ReadRecordBytes = ReadRecordBeats * 8;
  localparam int unsigned PageRecordBytes = PageRecordBeats * 8;

  // ---------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ModeSlc = 2'd0,
    ModeMlc = 2'd1,
    ModeTlc = 2'd2,
    ModeQlc = 2'd3
  } cell_mode_e;

  typedef enum logic [1:0] {
    OrderAscending  = 2'd0,
    OrderDescending = 2'd1,
    OrderBisecting  = 2'd2,
    OrderReserved   = 2'd3
  } order_e;

  typedef enum logic [2:0] {
    PhyCmd    = 3'd0,
    PhyAddr   = 3'd1,
    PhyDin    = 3'd2,
    PhyDout   = 3'd3,
    PhyWait   = 3'd4,
    PhyWaitRb = 3'd5,
    PhyTiming = 3'd6
  } phy_kind_e;

  typedef enum logic [3:0] {
    TplEnd       = 4'd0,
    TplCmd       = 4'd1,
    TplAddr      = 4'd2,
    TplAddrCol   = 4'd3,
    TplAddrRow   = 4'd4,
    TplDin       = 4'd5,
    TplDinOffset = 4'd6,
    TplWait      = 4'd7,
    TplWaitRb    = 4'd8,
    TplTiming    = 4'd9,
    TplDout      = 4'd10
  } tpl_kind_e;

  typedef enum logic [1:0] {
    EncTwos      = 2'd0,
    EncSignMag   = 2'd1,
    EncOffsetBin = 2'd2,
    EncReserved  = 2'd3
  } encoding_e;

  typedef enum logic [3:0] {
    StatusOk            = 4'd0,
    StatusInvalid       = 4'd1,
    StatusAborted       = 4'd2,
    StatusFlushed       = 4'd3,
    StatusPhyTimeout    = 4'd4,
    StatusPhyLength     = 4'd5,
    StatusAxiWriteError = 4'd6,
    StatusAxiReadError  = 4'd7
  } status_e;

  typedef enum logic [1:0] {
    SetFree  = 2'd0,
    SetFill  = 2'd1,
    SetDrain = 2'd2,
    SetHeld  = 2'd3
  } set_state_e;

  typedef enum logic [1:0] {
    ClassA      = 2'd0,
    ClassB      = 2'd1,
    ClassOther  = 2'd2,
    ClassOther3 = 2'd3
  } class_e;

  typedef enum logic [1:0] {
    SeqOpStart = 2'd0,
    SeqOpRead  = 2'd1,
    SeqOpEnd   = 2'd2
  } seq_op_e;

  // ---------------------------------------------------------------------------
  // Job descriptor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic hold;
    logic llr;
    logic classify;
    logic hist_dump;
    logic read_records;
    logic window;
  } capture_t;

  typedef struct packed {
    logic [JobIdBits-1:0]           job_id;
    logic [TargetBits-1:0]          target;
    cell_mode_e                     mode;
    logic [3:0]                     level_index;
    order_e                         order;
    capture_t                       capture;
    logic [RowBits-1:0]             row;
    logic signed [LevelBits-1:0]    start_offset;
    logic [ColumnBits-1:0]          column;
    logic [PageCountBits-1:0]       page_count;
    logic [RowBits-1:0]             row_stride;
    logic [LevelBits-1:0]           step;
    logic [BeatIndexBits-1:0]       page_beats;
    logic [LevelCountBits-1:0]      level_count;
    logic [RepeatBits-1:0]          repeat_count;
    logic [ValleyWidthCodeBits-1:0] valley_width;
    logic [BeatIndexBits-1:0]       window_start;
    logic [SoftStepBits-1:0]        soft_step;
    logic [BisectTargetBits-1:0]    bisect_target;
    logic [AxiAddrBits-1:0]         result_base;
    logic [AxiAddrBits-1:0]         ref_base;
    logic [31:0]                    ref_stride;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Completion entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PageCountBits-1:0]    pages_done;
    logic [5:0]                  reserved;
    logic                        valley_valid;
    logic                        bisect_found;
    logic signed [LevelBits-1:0] bisect_level;
    logic signed [LevelBits-1:0] valley;
    logic                        saturated;
    logic                        held;
    logic                        set_used;
    logic                        set_index;
    status_e                     status;
    logic [JobIdBits-1:0]        job_id;
  } cmpl_t;

  // ---------------------------------------------------------------------------
  // PHY command entry and command tables
  // ---------------------------------------------------------------------------
  typedef struct packed {
    phy_kind_e             kind;
    logic [TargetBits-1:0] target;
    logic [15:0]           arg;
  } phy_entry_t;

  typedef struct packed {
    tpl_kind_e                  kind;
    logic [TemplateArgBits-1:0] arg;
  } tpl_entry_t;

  typedef struct packed {
    logic                         polarity;
    logic signed [LevelBits-1:0]  max_offset;
    logic signed [LevelBits-1:0]  min_offset;
    logic [7:0]                   const_bits;
    logic [2:0]                   bit_pos;
    logic [3:0]                   field_width;
    encoding_e                    encoding;
    logic [TemplateIndexBits-1:0] read_start;
    logic [TemplateIndexBits-1:0] change_start;
  } level_entry_t;

  typedef struct packed {
    logic [TemplateIndexBits-1:0] end_start;
    logic [TemplateIndexBits-1:0] start_start;
  } mode_entry_t;

  typedef enum logic [1:0] {
    TableLevel    = 2'd0,
    TableMode     = 2'd1,
    TableTemplate = 2'd2
  } table_sel_e;

  typedef struct packed {
    table_sel_e                   table_sel;
    logic [TemplateIndexBits-1:0] index;
    logic                         word;
    logic [31:0]                  data;
  } table_write_t;

  // ---------------------------------------------------------------------------
  // Per-read context, carried from the sweep controller through the
  // sequencer to the delta engine with the DOUT it belongs to
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AxiAddrBits-1:0]      page_addr;
    logic [PageCountBits-1:0]    page_index;
    logic [ReadIndexBits-1:0]    read_index;
    logic signed [LevelBits-1:0] level;
    logic [RepeatIndexBits-1:0]  repeat_index;
    order_e                      order;
    logic                        polarity;
    logic                        first_of_page;
    logic                        first_of_level;
    logic                        last_of_level;
    logic                        last_of_page;
    logic                        classify;
    logic                        window;
    logic                        records;
    logic                        bisect;
    logic [BeatIndexBits-1:0]    window_start;
    logic [BeatIndexBits-1:0]    page_beats;
  } read_ctx_t;

  typedef struct packed {
    seq_op_e                     op;
    logic [TargetBits-1:0]       target;
    cell_mode_e                  mode;
    logic [LevelEntryBits-1:0]   level_entry;
    logic signed [LevelBits-1:0] level;
    logic                        change_level;
    logic [RowBits-1:0]          row;
    logic [ColumnBits-1:0]       column;
    read_ctx_t                   ctx;
  } seq_req_t;

  // ---------------------------------------------------------------------------
  // Per-read counts and histogram updates
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CellCountBits-1:0] conducting;
    logic [CellCountBits-1:0] flip_backs;
    logic [CellCountBits-1:0] toggles;
    logic [CellCountBits-1:0] binned_a;
    logic [CellCountBits-1:0] binned_b;
    logic [CellCountBits-1:0] binned_other;
    logic [CellCountBits-1:0] last_a;
    logic [CellCountBits-1:0] last_b;
    logic [CellCountBits-1:0] last_other;
    logic [CellCountBits-1:0] above_a;
    logic [CellCountBits-1:0] above_b;
    logic [CellCountBits-1:0] above_other;
  } read_counts_t;

  typedef struct packed {
    read_ctx_t    ctx;
    read_counts_t counts;
  } read_record_t;

  typedef struct packed {
    logic [BinAddrBits-1:0]   bin;
    logic [CellCountBits-1:0] add_a;
    logic [CellCountBits-1:0] add_b;
  } hist_update_t;

  typedef struct packed {
    logic [BinBits-1:0] b;
    logic [BinBits-1:0] a;
  } bin_pair_t;

  typedef struct packed {
    logic                   set_index;
    logic                   context_b;
    logic [BinAddrBits-1:0] bin;
  } hist_host_addr_t;

  // ---------------------------------------------------------------------------
  // End of page and end of job, from the sweep controller to the writer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AxiAddrBits-1:0]      page_addr;
    logic [PageCountBits-1:0]    page_index;
    logic [RowBits-1:0]          row;
    logic [ReadIndexBits-1:0]    reads;
    logic                        bisect_found;
    logic signed [LevelBits-1:0] bisect_level;
  } page_record_t;

  typedef struct packed {
    logic [JobIdBits-1:0]        job_id;
    status_e                     status;
    logic [AxiAddrBits-1:0]      result_base;
    logic                        write_record;
    logic                        hist_dump;
    logic                        llr;
    logic                        set_used;
    logic                        set_index;
    logic                        held;
    logic                        saturated;
    logic [PageCountBits-1:0]    pages_done;
    logic [31:0]                 reads_done;
    logic                        bisect_found;
    logic signed [LevelBits-1:0] bisect_level;
  } job_end_t;

  // ---------------------------------------------------------------------------
  // LLR and valley results
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RegionCount-1:0][SumBits-1:0] sum_b;
    logic [RegionCount-1:0][SumBits-1:0] sum_a;
    logic [RegionCount-1:0]              zero_b;
    logic [RegionCount-1:0]              zero_a;
    logic [RegionCount-1:0][LlrBits-1:0] llr;
    logic [SoftCount-1:0][LevelBits-1:0] soft_level;
    logic signed [LevelBits-1:0]         valley;
    logic                                valid;
  } llr_result_t;

  typedef struct packed {
    logic                           set_index;
    logic signed [LevelBits-1:0]    start_level;
    logic [LevelBits-1:0]           step;
    logic [LevelCountBits-1:0]      level_count;
    order_e                         order;
    logic [ValleyWidthCodeBits-1:0] valley_width;
    logic [SoftStepBits-1:0]        soft_step;
  } llr_req_t;

  // ---------------------------------------------------------------------------
  // Reference map fetch request
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                     buffer;
    logic [AxiAddrBits-1:0]   addr;
    logic [BeatIndexBits-1:0] page_beats;
  } fetch_req_t;

endpackage
