// =============================================================================
// ryg_rrs_sched_pkg.sv
// Context phases and views shared by the scheduler parts
// =============================================================================

package ryg_rrs_sched_pkg;

  import ryg_rrs_pkg::*;

  // ---------------------------------------------------------------------------
  // Context phases
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CtxIdle    = 3'd0,
    CtxWait    = 3'd1,
    CtxRead    = 3'd2,
    CtxSense   = 3'd3,
    CtxDue     = 3'd4,
    CtxOut     = 3'd5,
    CtxVerdict = 3'd6,
    CtxPost    = 3'd7
  } ctx_phase_e;

  // Pick classes, in priority order
  typedef enum logic [1:0] {
    PickDataOut = 2'd0,
    PickPoll    = 2'd1,
    PickRead    = 2'd2
  } pick_class_e;

  // ---------------------------------------------------------------------------
  // Context view
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ctx_phase_e               phase;
    logic [DieBits-1:0]       die;
    logic                     fresh;
    logic                     soft_next;
    logic                     soft_started;
    logic [SoftIndexBits-1:0] soft_pos;
    logic [AttemptBits-1:0]   attempts;
    logic [StepBits-1:0]      step;
    logic [StepBits-1:0]      next_step;
    logic                     buffer_valid;
    logic                     buffer;
    logic                     tag_valid;
    logic [TagBits-1:0]       tag;
    logic                     sent;
  } ctx_view_t;

  localparam int unsigned SettleCycles = 6;
  localparam int unsigned SettleBits = 3;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic ctx_owns(input ctx_phase_e phase);
    return phase inside {CtxRead, CtxSense, CtxDue, CtxOut};
  endfunction

  function automatic logic ctx_running(input ctx_phase_e phase);
    return (phase != CtxIdle) && (phase != CtxPost);
  endfunction

  // Next data-out of the context carries LLRs to the decoder. Only two fields
  // of the view are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic ctx_delivering(input ctx_view_t view);
    return !view.soft_next || (view.soft_pos == SoftIndexBits'(SoftReads - 1));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
