// =============================================================================
// ryg_rrs_sched_die.sv
// Die state and poll timers of the scheduler
// =============================================================================

module ryg_rrs_sched_die
  import ryg_rrs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TimerBits-1:0] poll_delay,
    input logic [TimerBits-1:0] poll_interval,
    input logic [TimerBits-1:0] poll_limit,

    // Waiting requests and owners
    input logic [DieCount-1:0] need,
    input logic [DieCount-1:0] owner_sense,

    // Operations
    input logic               read_done_valid,
    input logic [DieBits-1:0] read_done_die,
    input logic               poll_pick_valid,
    input logic [DieBits-1:0] pick_die,
    input logic               poll_valid,
    input logic [DieBits-1:0] poll_die,
    input logic               poll_ready,

    // Flush
    input logic                flush,
    input logic [DieCount-1:0] error_die,
    input logic [DieCount-1:0] cut_die,
    input logic                abort,

    // State
    output logic [DieCount-1:0] known,
    output logic [DieCount-1:0] known_next,
    output logic [DieCount-1:0] poll_ok,
    output logic [DieCount-1:0] polling,
    output logic [DieCount-1:0] die_timeout_unknown,
    output logic [DieCount-1:0] die_timeout_owner,
    output logic [DieCount-1:0] invalidate
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic [DieCount-1:0]                known_q;
  logic [DieCount-1:0]                armed_q;
  logic [DieCount-1:0]                polling_q;
  logic [DieCount-1:0][TimerBits-1:0] timer_q;
  logic [DieCount-1:0][TimerBits-1:0] busy_q;
  logic [DieCount-1:0]                invalidate_q;
  logic [DieCount-1:0]                known_d;
  logic [DieCount-1:0]                armed_d;
  logic [DieCount-1:0]                polling_d;
  logic [DieCount-1:0][TimerBits-1:0] timer_d;
  logic [DieCount-1:0][TimerBits-1:0] busy_d;
  logic [DieCount-1:0]                unknown_now;
  logic [DieCount-1:0]                busy_seen;
  logic [DieCount-1:0]                busy_limit;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    known_d             = known_q;
    armed_d             = armed_q;
    polling_d           = polling_q;
    timer_d             = timer_q;
    busy_d              = busy_q;
    die_timeout_unknown = '0;
    die_timeout_owner   = '0;
    unknown_now         = '0;
    busy_seen           = '0;

    for (int d = 0; d < DieCount; d++) begin
      busy_limit[d] = (poll_limit != '0) && (busy_q[d] + 1'b1 >= poll_limit);
      if (armed_q[d] && timer_q[d] != '0) timer_d[d] = timer_q[d] - 1'b1;
      if (!known_q[d] && need[d] && !armed_q[d] && !polling_q[d]) begin
        armed_d[d] = 1'b1;
        timer_d[d] = '0;
      end
    end

    // First poll of a read after POLL_DELAY
    if (read_done_valid) begin
      armed_d[read_done_die] = 1'b1;
      timer_d[read_done_die] = poll_delay;
      busy_d[read_done_die]  = '0;
    end

    // Picks
    if (poll_pick_valid) begin
      armed_d[pick_die]   = 1'b0;
      polling_d[pick_die] = 1'b1;
    end

    // Poll results
    if (poll_valid) begin
      polling_d[poll_die] = 1'b0;
      if (poll_ready) begin
        busy_d[poll_die]  = '0;
        known_d[poll_die] = 1'b1;
      end else if (!known_q[poll_die] || owner_sense[poll_die]) begin
        busy_seen[poll_die] = 1'b1;
      end
    end

    for (int d = 0; d < DieCount; d++) begin
      if (busy_seen[d] && busy_limit[d]) begin
        busy_d[d]  = '0;
        armed_d[d] = 1'b0;
        if (known_q[d]) begin
          die_timeout_owner[d] = 1'b1;
          unknown_now[d]       = 1'b1;
        end else begin
          die_timeout_unknown[d] = 1'b1;
        end
      end else if (busy_seen[d]) begin
        busy_d[d]  = busy_q[d] + 1'b1;
        armed_d[d] = 1'b1;
        timer_d[d] = poll_interval;
      end
    end

    // Errors and cuts make dies unknown
    if (flush) begin
      unknown_now = unknown_now | error_die | cut_die;
      polling_d   = '0;
    end
    if (abort) unknown_now = '1;

    for (int d = 0; d < DieCount; d++) begin
      if (unknown_now[d]) begin
        known_d[d] = 1'b0;
        armed_d[d] = 1'b0;
        busy_d[d]  = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q      <= '0;
      armed_q      <= '0;
      polling_q    <= '0;
      timer_q      <= '0;
      busy_q       <= '0;
      invalidate_q <= '0;
    end else begin
      known_q      <= known_d;
      armed_q      <= armed_d;
      polling_q    <= polling_d;
      timer_q      <= timer_d;
      busy_q       <= busy_d;
      invalidate_q <= unknown_now | die_timeout_unknown;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int d = 0; d < DieCount; d++) begin
      poll_ok[d] = armed_q[d] && (timer_q[d] == '0) && !polling_q[d] &&
          (known_q[d] ? owner_sense[d] : need[d]);
    end
  end

  assign known      = known_q;
  assign known_next = known_d;
  assign polling    = polling_q;
  assign invalidate = invalidate_q;

endmodule
