// =============================================================================
// ryg_delta_pkg.sv
// Internal types of the page delta engine
// =============================================================================

package ryg_delta_pkg;

  import ryg_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned TagBits = 3;
  localparam int unsigned SlotCount = 2;
  localparam int unsigned HalfStateBits = BeatBits * StateBits;
  localparam int unsigned HalfClassBits = BeatBits * ClassBits;
  localparam int unsigned PopBits = $clog2(BeatBits + 1);
  localparam int unsigned BeatFifoDepth = 8;
  localparam int unsigned StateFifoDepth = 4;
  localparam int unsigned ClassFifoDepth = 4;
  localparam int unsigned WriteQueueDepth = 2;
  localparam int unsigned UpdateFifoDepth = 2;
  localparam int unsigned RecordFifoDepth = 2;
  localparam int unsigned DumpFifoDepth = 2;
  localparam int unsigned FlightBits = 2;
  localparam int unsigned BeatCountBits = $clog2(BeatFifoDepth + 1);
  localparam int unsigned UpdateCountBits = $clog2(UpdateFifoDepth + 1);
  localparam int unsigned RecordCountBits = $clog2(RecordFifoDepth + 1);
  localparam int unsigned DumpCountBits = $clog2(DumpFifoDepth + 1);

  // Pages shorter than this wait for the previous read to finish before the
  // next burst gets credit, because their write-backs would meet the reads of
  // the next burst on the page-state port.
  localparam int unsigned ShortPageBeats = 16;

  // Beats allowed to wait in the beat FIFO when credit is granted. Room does not
  // depend on it, because credit also waits until the last burst has delivered
  // every beat, and after a length error until the stop, so no burst that ended
  // short leaves words behind for the next read. After a DOUT only the first
  // class word of the new read is late, by two cycles, so the FIFO never holds
  // more than BeatLevelMax beats. Any value up to BeatFifoDepth - 3 leaves an
  // entry free for every arriving beat. It is kept at 2 to leave half the FIFO
  // spare.
  localparam int unsigned CreditLagMax = 2;

  // verilator lint_off UNUSEDPARAM
  // Read only by the bound checker and the proof
  localparam int unsigned BeatLevelMax = CreditLagMax + 2;
  // verilator lint_on UNUSEDPARAM

  // ---------------------------------------------------------------------------
  // Cell state, three bits a cell: {kind, raw}
  // ---------------------------------------------------------------------------
  // Seen means conducted in the current level inside a level, and conducted
  // in the previous level at a level boundary. Run only exists inside a level.
  typedef enum logic [1:0] {
    KindNever  = 2'd0,
    KindRun    = 2'd1,
    KindSeen   = 2'd2,
    KindBinned = 2'd3
  } cell_kind_e;

  typedef struct packed {
    cell_kind_e kind;
    logic       raw;
  } cell_state_t;

  // ---------------------------------------------------------------------------
  // Beats, prefetched words and burst slots
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TagBits-1:0]       tag;
    logic [BeatIndexBits-1:0] index;
    logic                     marker;
    logic                     last;
    logic                     error;
    logic [BeatBits-1:0]      data;
  } beat_t;

  typedef struct packed {
    logic [TagBits-1:0]       tag;
    logic [PairIndexBits-1:0] pair;
    logic [StateWordBits-1:0] word;
  } state_entry_t;

  typedef struct packed {
    logic [TagBits-1:0]       tag;
    logic [PairIndexBits-1:0] pair;
    logic [ClassWordBits-1:0] word;
  } class_entry_t;

  typedef struct packed {
    logic                        valid;
    logic [TagBits-1:0]          tag;
    logic [BeatIndexBits-1:0]    beats;
    logic signed [LevelBits-1:0] bin_level;
    logic                        window_buffer;
    read_ctx_t                   ctx;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Cell stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic first_of_page;
    logic first_of_level;
    logic last_of_level;
    logic last_of_page;
    logic repeat_later;
    logic descending;
    logic bisect;
  } cell_ctrl_t;

  typedef struct packed {
    logic [BeatBits-1:0] conduct;
    logic [BeatBits-1:0] flip;
    logic [BeatBits-1:0] toggle;
    logic [BeatBits-1:0] binned;
    logic [BeatBits-1:0] last;
    logic [BeatBits-1:0] above;
  } cell_masks_t;

  typedef struct packed {
    logic                      buffer;
    logic [WindowAddrBits-1:0] addr;
    logic                      whole;
    logic [LevelBits-1:0]      level;
    logic [BeatBits-1:0]       conduct;
    logic [BeatBits-1:0]       level_write;
    logic [BeatBits-1:0]       flip_write;
  } window_write_t;

  typedef struct packed {
    logic               valid;
    logic [TagBits-1:0] tag;
    logic               last;
    logic               error;
  } stage_t;

  // ---------------------------------------------------------------------------
  // End of read
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BinAddrBits-1:0]   binned_bin;
    logic [CellCountBits-1:0] binned_a;
    logic [CellCountBits-1:0] binned_b;
    logic [BinAddrBits-1:0]   last_bin;
    logic [CellCountBits-1:0] last_a;
    logic [CellCountBits-1:0] last_b;
    logic [CellCountBits-1:0] above_a;
    logic [CellCountBits-1:0] above_b;
  } read_updates_t;

  typedef struct packed {
    logic                   buffer;
    logic [AxiAddrBits-1:0] addr;
  } dump_req_t;

endpackage
