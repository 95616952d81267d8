// =============================================================================
// ryg_rrs_sched_arb.sv
// Candidates per die and the channel pick
// =============================================================================

module ryg_rrs_sched_arb
  import ryg_rrs_pkg::*;
  import ryg_rrs_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Context and die state
    input ctx_view_t [CtxCount-1:0]               views,
    input logic      [CtxCount-1:0][CtxCount-1:0] older,
    input logic      [DieCount-1:0]               die_known,
    input logic      [DieCount-1:0]               poll_ok,
    input logic                                   credit_ok,
    input logic                                   tag_ok,
    input logic                                   buffer_ok,
    input logic                                   settle_busy,

    // Pick
    input  logic                      enable,
    output logic                      pick_valid,
    output pick_class_e               pick_class,
    output logic        [DieBits-1:0] pick_die,
    output logic        [CtxBits-1:0] pick_ctx,

    // The same pick as one strobe per context, for the context table
    output logic [CtxCount-1:0] pick_dout,
    output logic [CtxCount-1:0] pick_read
);

  localparam int unsigned ClassCount = 3;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic        [  DieCount-1:0]              owned;
  logic        [  CtxCount-1:0]              read_eligible;
  logic        [  CtxCount-1:0]              out_eligible;
  logic        [  DieCount-1:0]              dout_any;
  logic        [  DieCount-1:0][CtxBits-1:0] dout_ctx;
  logic        [  DieCount-1:0]              read_any;
  logic        [  DieCount-1:0][CtxBits-1:0] read_ctx;

  logic        [  DieCount-1:0]              dout_q;
  logic        [  DieCount-1:0][CtxBits-1:0] dout_ctx_q;
  logic        [  DieCount-1:0]              poll_q;
  logic        [  DieCount-1:0]              read_q;
  logic        [  DieCount-1:0][CtxBits-1:0] read_ctx_q;
  logic        [ClassCount-1:0][DieBits-1:0] last_q;

  logic        [  DieCount-1:0]              dout_win;
  logic        [  DieCount-1:0]              poll_win;
  logic        [  DieCount-1:0]              read_win;
  logic        [  DieCount-1:0]              die_win;
  pick_class_e                               class_pick;
  logic        [   DieBits-1:0]              die_pick;

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  always_comb begin
    owned = '0;
    for (int c = 0; c < CtxCount; c++) begin
      if (ctx_owns(views[c].phase)) owned[views[c].die] = 1'b1;
    end

    for (int c = 0; c < CtxCount; c++) begin
      read_eligible[c] = (views[c].phase == CtxWait) && die_known[views[c].die] &&
          !owned[views[c].die] &&
          !(views[c].soft_next && !views[c].buffer_valid && !buffer_ok);
      out_eligible[c] = (views[c].phase == CtxDue) && die_known[views[c].die] &&
          (!ctx_delivering(views[c]) ||
           (!settle_busy && (views[c].tag_valid || (credit_ok && tag_ok))));
    end
  end

  // Buffer holders first, then the oldest in acceptance order
  always_comb begin
    logic [CtxCount-1:0] on_die;
    logic [CtxCount-1:0] holders;
    logic [CtxCount-1:0] pool;

    for (int d = 0; d < DieCount; d++) begin
      dout_any[d] = 1'b0;
      dout_ctx[d] = '0;
      read_any[d] = 1'b0;
      read_ctx[d] = '0;

      for (int c = 0; c < CtxCount; c++) begin
        on_die[c] = (views[c].die == DieBits'(d));
        if (out_eligible[c] && on_die[c]) begin
          dout_any[d] = 1'b1;
          dout_ctx[d] = CtxBits'(c);
        end
      end

      holders = read_eligible & on_die;
      for (int c = 0; c < CtxCount; c++) holders[c] = holders[c] && views[c].buffer_valid;
      pool = (|holders) ? holders : (read_eligible & on_die);
      read_any[d] = |pool;

      for (int c = 0; c < CtxCount; c++) begin
        if (pool[c] && !(|(pool & older_than(CtxBits'(c))))) read_ctx[d] = CtxBits'(c);
      end
    end
  end

  function automatic logic [CtxCount-1:0] older_than(input logic [CtxBits-1:0] c);
    for (int e = 0; e < CtxCount; e++) older_than[e] = older[e][c];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dout_q     <= '0;
      dout_ctx_q <= '0;
      poll_q     <= '0;
      read_q     <= '0;
      read_ctx_q <= '0;
    end else begin
      dout_q     <= dout_any;
      dout_ctx_q <= dout_ctx;
      poll_q     <= poll_ok;
      read_q     <= read_any;
      read_ctx_q <= read_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Pick, round robin over dies within a class
  // ---------------------------------------------------------------------------
  // The first die after the class's last pick, as a one-hot vector. Each
  // class has its own, so the class choice only selects among them.
  function automatic logic [DieCount-1:0] next_die(input logic [DieCount-1:0] dies,
                                                   input logic [DieBits-1:0] last);
    logic [DieBits-1:0] die;
    next_die = '0;
    for (int step = DieCount; step >= 1; step--) begin
      die = last + DieBits'(step);
      if (dies[die]) next_die = DieCount'(1) << die;
    end
  endfunction

  assign dout_win = next_die(dout_q, last_q[PickDataOut]);
  assign poll_win = next_die(poll_q, last_q[PickPoll]);
  assign read_win = next_die(read_q, last_q[PickRead]);

  always_comb begin
    if (|dout_q) begin
      class_pick = PickDataOut;
      die_win    = dout_win;
    end else if (|poll_q) begin
      class_pick = PickPoll;
      die_win    = poll_win;
    end else begin
      class_pick = PickRead;
      die_win    = read_win;
    end

    die_pick = '0;
    for (int d = 0; d < DieCount; d++) begin
      if (die_win[d]) die_pick = DieBits'(d);
    end
  end

  assign pick_valid = enable && (|die_win);
  assign pick_class = class_pick;
  assign pick_die   = die_pick;

  always_comb begin
    unique case (class_pick)
      PickDataOut: pick_ctx = dout_ctx_q[die_pick];
      PickRead:    pick_ctx = read_ctx_q[die_pick];
      default:     pick_ctx = '0;
    endcase
  end

  // A data-out wins whenever one is registered, a read only with no data-out
  // and no poll
  always_comb begin
    for (int c = 0; c < CtxCount; c++) begin
      pick_dout[c] = 1'b0;
      pick_read[c] = 1'b0;
      for (int d = 0; d < DieCount; d++) begin
        if (dout_win[d] && dout_ctx_q[d] == CtxBits'(c)) pick_dout[c] = enable;
        if (read_win[d] && read_ctx_q[d] == CtxBits'(c)) pick_read[c] = enable;
      end
      if ((|dout_q) || (|poll_q)) pick_read[c] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= {ClassCount{DieBits'(DieCount - 1)}};
    end else if (pick_valid) begin
      last_q[class_pick] <= die_pick;
    end
  end

endmodule
