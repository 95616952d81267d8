// =============================================================================
// ryg_cover_llr_chk.sv
// Cover points of the LLR and valley unit
// =============================================================================

module ryg_cover_llr_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the structs they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,

    input logic        sweep_unit_stop,
    input logic        sweep_llr_start,
    input llr_req_t    sweep_llr_req,
    input logic        llr_sweep_done,
    input llr_result_t llr_wr_result,
    input logic        llr_regs_busy
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [LevelBits-1:0] SoftLowest = 8'h80;
  localparam logic [LevelBits-1:0] SoftHighest = 8'h7F;

  logic [RegionCount-1:0] zero_a;
  logic [RegionCount-1:0] zero_b;

  assign zero_a = llr_wr_result.zero_a;
  assign zero_b = llr_wr_result.zero_b;

  c_valley_width_0 :
  cover property (@(posedge clk) sweep_llr_start && (sweep_llr_req.valley_width == 2'd0));
  c_valley_width_1 :
  cover property (@(posedge clk) sweep_llr_start && (sweep_llr_req.valley_width == 2'd1));
  c_valley_width_2 :
  cover property (@(posedge clk) sweep_llr_start && (sweep_llr_req.valley_width == 2'd2));
  c_valley_width_3 :
  cover property (@(posedge clk) sweep_llr_start && (sweep_llr_req.valley_width == 2'd3));
  c_llr_one_level :
  cover property (@(posedge clk) sweep_llr_start && (sweep_llr_req.level_count == LevelCountBits'(1)));
  c_llr_zero_a :
  cover property (@(posedge clk) llr_sweep_done && ((zero_a & ~zero_b) != '0));
  c_llr_zero_b :
  cover property (@(posedge clk) llr_sweep_done && ((zero_b & ~zero_a) != '0));
  c_llr_zero_both :
  cover property (@(posedge clk) llr_sweep_done && ((zero_a & zero_b) != '0));
  c_llr_soft_clamp :
  cover property (@(posedge clk) llr_sweep_done &&
    ((llr_wr_result.soft_level[0] == SoftLowest) ||
     (llr_wr_result.soft_level[SoftCount-1] == SoftHighest)));
  c_llr_stop :
  cover property (@(posedge clk) sweep_unit_stop && llr_regs_busy);

endmodule

bind ryg_llr_valley ryg_cover_llr_chk u_cover_chk (.*);
