// =============================================================================
// ryg_rrs_sched_ctrl.sv
// Abort and restore control of the scheduler
// =============================================================================

module ryg_rrs_sched_ctrl
  import ryg_pkg::ModeCount;
  import ryg_pkg::ModeSlc;
  import ryg_pkg::cell_mode_e;
  import ryg_rrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands and configuration
    input logic                 regs_sched_abort,
    input logic                 regs_sched_restore,
    input logic [  DieBits-1:0] die_last,
    input logic [ModeCount-1:0] restore_modes,

    // Scheduler state
    input logic                work_busy,
    input logic                op_busy,
    input logic                op_done,
    input logic                flush_pending,
    input logic                settle_busy,
    input logic [DieCount-1:0] error_die,
    input logic [DieCount-1:0] known,
    input logic [DieCount-1:0] known_next,
    input logic [DieCount-1:0] die_timeout_unknown,

    // Abort
    output logic abort_start,
    output logic aborting,
    output logic abort_window,
    output logic abort_done,

    // Restore
    output logic                     restore_busy,
    output logic                     restore_active,
    output logic                     restore_polling,
    output logic       [DieBits-1:0] restore_die,
    output logic                     restore_issue,
    output cell_mode_e               restore_mode,
    output logic                     restore_end,
    output logic                     restore_failed
);

  typedef enum logic [2:0] {
    RestoreIdle = 3'd0,
    RestoreDie  = 3'd1,
    RestorePoll = 3'd2,
    RestoreMode = 3'd3,
    RestoreOp   = 3'd4,
    RestoreWait = 3'd5
  } restore_state_e;

  localparam logic [2:0] RestoreStartDelay = 3'd4;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                           busy;
  logic                           flush_now;
  logic                           aborting_q;
  logic                           abort_seen_q;
  logic                           abort_idle;
  restore_state_e                 restore_q;
  restore_state_e                 restore_d;
  logic           [  DieBits-1:0] restore_die_q;
  logic           [  DieBits-1:0] restore_die_d;
  logic           [ModeCount-1:0] restore_left_q;
  logic           [ModeCount-1:0] restore_left_d;
  logic                           restore_failed_q;
  logic                           restore_failed_d;
  logic                           restore_next;
  logic           [          2:0] restore_wait_q;
  logic           [          2:0] restore_wait_d;

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  assign busy         = work_busy || aborting_q || (restore_q != RestoreIdle);
  assign abort_start  = regs_sched_abort && busy;
  assign flush_now    = (|error_die) || abort_start;
  assign abort_idle   = aborting_q && !flush_pending && !settle_busy && !work_busy;
  assign abort_done   = abort_idle || (regs_sched_abort && !busy);
  assign aborting     = aborting_q;

  // A request accepted in the cycle of the CMD.ABORT access starts one cycle
  // after the abort pulse, so starts are aborted for one more cycle
  assign abort_window = regs_sched_abort || abort_seen_q || aborting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
    end else begin
      abort_seen_q <= regs_sched_abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
    end else if (abort_start) begin
      aborting_q <= 1'b1;
    end else if (abort_idle) begin
      aborting_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Restore
  // ---------------------------------------------------------------------------
  always_comb begin
    restore_mode = ModeSlc;
    for (int m = ModeCount - 1; m >= 0; m--) begin
      if (restore_left_q[m]) restore_mode = cell_mode_e'(m);
    end
  end

  assign restore_issue = (restore_q == RestoreMode) && (|restore_left_q) && !op_busy &&
      !flush_pending && !flush_now;

  always_comb begin
    restore_d        = restore_q;
    restore_wait_d   = restore_wait_q;
    restore_die_d    = restore_die_q;
    restore_left_d   = restore_left_q;
    restore_failed_d = restore_failed_q;
    restore_next     = 1'b0;
    restore_end      = 1'b0;

    unique case (restore_q)
      // A request accepted in the cycle of the CMD.RESTORE access starts two
      // cycles later, so the restore holds the port and lets such requests
      // start and complete before it takes the dies.
      RestoreIdle: begin
        if (regs_sched_restore && !aborting_q) begin
          restore_d        = RestoreWait;
          restore_wait_d   = RestoreStartDelay;
          restore_failed_d = 1'b0;
        end
      end

      RestoreWait: begin
        if (restore_wait_q != '0) begin
          restore_wait_d = restore_wait_q - 1'b1;
        end else if (!work_busy) begin
          restore_d     = RestoreDie;
          restore_die_d = '0;
        end
      end

      RestoreDie: begin
        if (known[restore_die_q]) begin
          restore_d      = RestoreMode;
          restore_left_d = restore_modes;
        end else begin
          restore_d = RestorePoll;
        end
      end

      RestorePoll: begin
        if (die_timeout_unknown[restore_die_q]) restore_failed_d = 1'b1;
        if (die_timeout_unknown[restore_die_q] || error_die[restore_die_q]) begin
          restore_next = 1'b1;
        end else if (known_next[restore_die_q]) begin
          restore_d      = RestoreMode;
          restore_left_d = restore_modes;
        end
      end

      RestoreMode: begin
        if (!(|restore_left_q)) begin
          restore_next = 1'b1;
        end else if (restore_issue) begin
          restore_d                    = RestoreOp;
          restore_left_d[restore_mode] = 1'b0;
        end
      end

      RestoreOp: begin
        if (flush_now) restore_next = 1'b1;
        else if (op_done) restore_d = RestoreMode;
      end

      default: restore_d = RestoreIdle;
    endcase

    if (restore_next) begin
      if (restore_die_q == die_last) begin
        restore_d   = RestoreIdle;
        restore_end = 1'b1;
      end else begin
        restore_d     = RestoreDie;
        restore_die_d = restore_die_q + 1'b1;
      end
    end

    if (abort_start) begin
      restore_d   = RestoreIdle;
      restore_end = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_q        <= RestoreIdle;
      restore_wait_q   <= '0;
      restore_die_q    <= '0;
      restore_left_q   <= '0;
      restore_failed_q <= 1'b0;
    end else begin
      restore_q        <= restore_d;
      restore_wait_q   <= restore_wait_d;
      restore_die_q    <= restore_die_d;
      restore_left_q   <= restore_left_d;
      restore_failed_q <= restore_failed_d;
    end
  end

  assign restore_busy    = (restore_q != RestoreIdle);
  assign restore_active  = restore_busy && (restore_q != RestoreWait);
  assign restore_polling = (restore_q == RestorePoll);
  assign restore_die     = restore_die_q;
  assign restore_failed  = restore_failed_q;

endmodule
