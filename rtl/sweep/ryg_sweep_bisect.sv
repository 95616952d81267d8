// =============================================================================
// ryg_sweep_bisect.sv
// Bisect stepper with level sums, moves and page result
// =============================================================================

module ryg_sweep_bisect
  import ryg_pkg::*;
#(
    localparam int unsigned TargetSumBits = BisectTargetBits + RepeatBits
) (
    input logic clk,
    input logic rst_n,

    input logic                            job_load,
    input logic                            bisect_job,
    input logic        [    LevelBits-1:0] step,
    input logic signed [    LevelBits-1:0] min_offset,
    input logic signed [    LevelBits-1:0] max_offset,
    input logic        [TargetSumBits-1:0] target_repeat,

    input logic                     read_done,
    input logic [CellCountBits-1:0] conducting,
    input logic                     done_first_of_level,
    input logic                     done_last_of_level,

    input  logic signed [LevelBits-1:0] level_offset,
    output logic                        level_final,
    output logic                        decide_pending,
    output logic                        move_valid,
    output logic signed [LevelBits-1:0] move_offset,
    output logic                        page_end,
    output logic                        page_found,
    output logic signed [LevelBits-1:0] page_level
);

  localparam int unsigned WideBits = LevelBits + 2;
  localparam logic [LevelBits-1:0] MoveOne = LevelBits'(1'b1);

  // ---------------------------------------------------------------------------
  // Conducting sum over the repeats of a level
  // ---------------------------------------------------------------------------
  logic [TargetSumBits-1:0] sum_q;
  logic [TargetSumBits-1:0] sum_now;
  logic                     decide_q;
  logic                     reached_q;

  assign sum_now = (done_first_of_level ? '0 : sum_q) + TargetSumBits'(conducting);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q     <= '0;
      decide_q  <= 1'b0;
      reached_q <= 1'b0;
    end else if (job_load) begin
      sum_q     <= '0;
      decide_q  <= 1'b0;
      reached_q <= 1'b0;
    end else begin
      decide_q <= bisect_job && read_done && done_last_of_level;
      if (bisect_job && read_done) begin
        sum_q     <= sum_now;
        reached_q <= (sum_now >= target_repeat);
      end
    end
  end

  assign decide_pending = decide_q;

  // ---------------------------------------------------------------------------
  // Next level, clamped to the level entry's limits
  // ---------------------------------------------------------------------------
  logic        [LevelBits-1:0] move_q;
  logic                        final_q;
  logic signed [ WideBits-1:0] offset_wide;
  logic signed [ WideBits-1:0] move_wide;
  logic signed [ WideBits-1:0] candidate;

  assign offset_wide = WideBits'(level_offset);
  assign move_wide   = signed'(WideBits'(move_q));
  assign candidate   = reached_q ? offset_wide - move_wide : offset_wide + move_wide;

  always_comb begin
    if (candidate < WideBits'(min_offset)) begin
      move_offset = min_offset;
    end else if (candidate > WideBits'(max_offset)) begin
      move_offset = max_offset;
    end else begin
      move_offset = LevelBits'(candidate);
    end
  end

  assign level_final = final_q;
  assign move_valid  = decide_q && !final_q;
  assign page_end    = decide_q && final_q;

  // ---------------------------------------------------------------------------
  // Lowest visited level that reached the target
  // ---------------------------------------------------------------------------
  logic                        found_q;
  logic signed [LevelBits-1:0] found_level_q;
  logic                        lower;

  assign lower      = !found_q || (level_offset < found_level_q);
  assign page_found = found_q || reached_q;
  assign page_level = (reached_q && lower) ? level_offset : found_level_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_q        <= '0;
      final_q       <= 1'b0;
      found_q       <= 1'b0;
      found_level_q <= '0;
    end else if (job_load || page_end) begin
      move_q        <= step;
      final_q       <= 1'b0;
      found_q       <= 1'b0;
      found_level_q <= '0;
    end else if (move_valid) begin
      move_q        <= move_q >> 1;
      final_q       <= (move_q == MoveOne);
      found_q       <= page_found;
      found_level_q <= page_level;
    end
  end

endmodule
