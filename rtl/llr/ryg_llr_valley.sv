// =============================================================================
// ryg_llr_valley.sv
// Valley search, region sums and LLR table of a set
// =============================================================================

module ryg_llr_valley
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     sweep_unit_stop,
    input  logic     sweep_llr_start,
    input  llr_req_t sweep_llr_req,
    output logic     llr_sweep_done,

    output logic                        llr_hist_read_valid,
    input  logic                        hist_llr_read_ready,
    output logic      [BinAddrBits-1:0] llr_hist_read_bin,
    input  logic                        hist_llr_read_data_valid,
    input  bin_pair_t                   hist_llr_read_data,

    output llr_result_t llr_wr_result,
    output llr_result_t llr_regs_result,
    output logic        llr_regs_busy
);

  localparam int unsigned OutstandingMax = 4;
  localparam int unsigned OutstandingBits = 3;
  localparam int unsigned IndexBits = LevelCountBits;
  localparam int unsigned PairSumBits = BinBits + 1;
  localparam int unsigned WindowMax = 7;
  localparam int unsigned PairLowBits = BinBits / 2;
  localparam int unsigned MovingBits = PairSumBits + 3;
  localparam int unsigned MovingLowBits = MovingBits / 2;
  localparam int unsigned MovingHighBits = MovingBits - MovingLowBits;
  localparam int unsigned WideLevelBits = 11;
  localparam int unsigned RegionBits = 3;
  localparam int unsigned SumLowBits = SumBits / 2;
  localparam int unsigned ConvCount = 2 * RegionCount;
  localparam int unsigned ConvTagBits = 4;
  localparam int unsigned LlrDiffBits = Log2Bits + 1;

  localparam logic signed [WideLevelBits-1:0] LevelMin = -WideLevelBits'(128);
  localparam logic signed [WideLevelBits-1:0] LevelMax = WideLevelBits'(127);
  localparam logic [LlrBits-1:0] LlrPosSat = {1'b0, {(LlrBits - 1) {1'b1}}};
  localparam logic [LlrBits-1:0] LlrNegSat = {1'b1, {(LlrBits - 1) {1'b0}}};

  typedef enum logic [3:0] {
    StIdle,
    StBase,
    StPeakStart,
    StPeak,
    StRange,
    StValley,
    StSelect,
    StSoft,
    StRegion,
    StConvert,
    StLlr,
    StDrain
  } state_e;

  // ===========================================================================
  // Control state
  // ===========================================================================
  state_e                            state_q;
  // The histogram RAM serves its DRAIN set by itself, so the request's set index is not used
  // verilator lint_off UNUSEDSIGNAL
  llr_req_t                          req_q;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [      LevelBits-1:0] low_level_q;
  logic        [      IndexBits-1:0] level_count_q;
  logic        [      IndexBits-1:0] issue_index_q;
  logic signed [      LevelBits-1:0] issue_level_q;
  logic        [      IndexBits-1:0] response_index_q;
  logic        [OutstandingBits-1:0] outstanding_q;
  logic                              issue_done_q;
  logic        [        IndexBits:0] issue_total;
  logic                              pass_start;
  logic                              read_fire;

  assign read_fire = llr_hist_read_valid && hist_llr_read_ready;

  // Reads per pass: the visited bins, plus the above-range pair in the region pass
  assign issue_total = (state_q == StRegion) ? {1'b0, level_count_q} + 1'b1 : {1'b0, level_count_q};

  // ===========================================================================
  // Lowest visited level
  // ===========================================================================
  logic signed [WideLevelBits+IndexBits-1:0] span_d;
  // Visited levels lie in the code range by the descriptor checks, so the low byte is enough
  // verilator lint_off UNUSEDSIGNAL
  logic signed [WideLevelBits+IndexBits-1:0] low_wide_d;
  // verilator lint_on UNUSEDSIGNAL

  assign span_d = $signed({1'b0, req_q.level_count - 1'b1}) * $signed({1'b0, req_q.step});
  assign low_wide_d = (req_q.order == OrderDescending) ? (WideLevelBits + IndexBits)'(req_q.start_level) - span_d
                                                       : (WideLevelBits + IndexBits)'(req_q.start_level);

  // ===========================================================================
  // Bin reads
  // ===========================================================================
  assign llr_hist_read_valid = (state_q inside {StPeak, StValley, StRegion})
                             && !issue_done_q && (outstanding_q < OutstandingBits'(OutstandingMax));
  assign llr_hist_read_bin = ({1'b0, issue_index_q} == {1'b0, level_count_q})
                           ? BinAddrBits'(AboveBin)
                           : {1'b0, ~issue_level_q[LevelBits-1], issue_level_q[LevelBits-2:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (read_fire != hist_llr_read_data_valid) begin
      outstanding_q <= read_fire ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_q <= '0;
      issue_level_q <= '0;
      issue_done_q  <= 1'b0;
    end else if (pass_start) begin
      issue_index_q <= '0;
      issue_level_q <= low_level_q;
      issue_done_q  <= 1'b0;
    end else if (read_fire) begin
      issue_index_q <= issue_index_q + 1'b1;
      issue_level_q <= issue_level_q + req_q.step;
      issue_done_q  <= ({1'b0, issue_index_q} + 1'b1 == issue_total);
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================
  logic                    hist_valid_q;
  bin_pair_t               hist_pair_q;
  logic                    response_valid;
  logic                    response_last;
  logic                    response_above;
  logic      [BinBits-1:0] response_a;
  logic      [BinBits-1:0] response_b;

  // Bin pairs are registered on arrival, because the histogram RAM chooses the word late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= 1'b0;
    end else begin
      hist_valid_q <= hist_llr_read_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_llr_read_data_valid) begin
      hist_pair_q <= hist_llr_read_data;
    end
  end

  assign response_valid = hist_valid_q && (state_q != StDrain);
  assign response_a     = hist_pair_q.a;
  assign response_b     = hist_pair_q.b;
  assign response_above = (state_q == StRegion) && (response_index_q == level_count_q);
  assign response_last  = ({1'b0, response_index_q} + 1'b1 == issue_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_index_q <= '0;
    end else if (pass_start) begin
      response_index_q <= '0;
    end else if (response_valid) begin
      response_index_q <= response_index_q + 1'b1;
    end
  end

  // ===========================================================================
  // Peak pass
  // ===========================================================================
  logic [  BinBits-1:0] peak_a_value_q;
  logic [  BinBits-1:0] peak_b_value_q;
  logic [IndexBits-1:0] peak_a_index_q;
  logic [IndexBits-1:0] peak_b_index_q;
  logic [IndexBits-1:0] search_low_q;
  logic [IndexBits-1:0] search_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_a_value_q <= '0;
      peak_b_value_q <= '0;
      peak_a_index_q <= '0;
      peak_b_index_q <= '0;
    end else if (state_q == StPeakStart) begin
      peak_a_value_q <= '0;
      peak_b_value_q <= '0;
      peak_a_index_q <= '0;
      peak_b_index_q <= '0;
    end else if (response_valid && (state_q == StPeak)) begin
      if (response_a > peak_a_value_q) begin
        peak_a_value_q <= response_a;
        peak_a_index_q <= response_index_q;
      end
      if (response_b > peak_b_value_q) begin
        peak_b_value_q <= response_b;
        peak_b_index_q <= response_index_q;
      end
    end
  end

  // Search range between the peaks, never below index 1
  logic [IndexBits-1:0] peak_low;
  logic [IndexBits-1:0] peak_high;

  assign peak_low  = (peak_a_index_q < peak_b_index_q) ? peak_a_index_q : peak_b_index_q;
  assign peak_high = (peak_a_index_q < peak_b_index_q) ? peak_b_index_q : peak_a_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_low_q  <= '0;
      search_high_q <= '0;
    end else if (state_q == StRange) begin
      search_low_q  <= (peak_low == '0) ? IndexBits'(1) : peak_low;
      search_high_q <= (peak_high == '0) ? IndexBits'(1) : peak_high;
    end
  end

  // ===========================================================================
  // Valley pass: moving sum over the window, then the minimum in range
  // ===========================================================================
  logic [                        2:0] half_width;
  logic                               pad_active_q;
  logic [                        2:0] pad_count_q;
  logic                               pair_valid;
  logic                               pair_valid_q;
  logic [              PairLowBits:0] pair_low_q;
  logic [      BinBits-1:PairLowBits] pair_high_a_q;
  logic [      BinBits-1:PairLowBits] pair_high_b_q;
  logic                               element_valid;
  logic [            PairSumBits-1:0] element_value;
  logic [            PairSumBits-1:0] window_q         [WindowMax];
  logic [            PairSumBits-1:0] leaving_value;
  logic                               element_valid_s0;
  logic [            PairSumBits-1:0] leaving_s0;
  logic [                IndexBits:0] element_index_s0;
  logic                               diff_valid_s1;
  logic [          MovingLowBits-1:0] diff_low_s1;
  logic                               diff_borrow_s1;
  logic [PairSumBits-1:MovingLowBits] element_high_s1;
  logic [PairSumBits-1:MovingLowBits] leaving_high_s1;
  logic [                IndexBits:0] element_index_q;
  logic [                IndexBits:0] diff_index_s1;
  logic                               moving_valid_s2;
  logic [          MovingLowBits-1:0] moving_low_s2;
  logic                               moving_carry_s2;
  logic [         MovingHighBits-1:0] diff_high_s2;
  logic [                IndexBits:0] moving_index_s2;
  logic                               moving_valid_s3;
  logic [          MovingLowBits-1:0] moving_low_s3;
  logic [         MovingHighBits-1:0] moving_high_s3;
  logic [             MovingBits-1:0] moving_sum_s3;
  logic [                IndexBits:0] moving_index_s3;
  logic [             MovingBits-1:0] valley_sum_q;
  logic [              IndexBits-1:0] valley_index_q;
  logic                               valley_found_q;
  logic [                IndexBits:0] center_index;
  logic                               valley_pass_done;

  assign half_width = {1'b0, req_q.valley_width};
  assign pair_valid = ((state_q == StValley) && response_valid) || pad_active_q;
  assign element_valid = pair_valid_q;
  assign element_value = {
    (PairSumBits - PairLowBits)'(pair_high_a_q) + (PairSumBits - PairLowBits)'(pair_high_b_q)
        + (PairSumBits - PairLowBits)'(pair_low_q[PairLowBits]),
    pair_low_q[PairLowBits-1:0]
  };
  assign leaving_value = window_q[{half_width[1:0], 1'b0}];

  // Trailing zero elements close the windows of the last h levels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_active_q <= 1'b0;
      pad_count_q  <= '0;
    end else if (state_q != StValley) begin
      pad_active_q <= 1'b0;
      pad_count_q  <= '0;
    end else if (response_valid && response_last) begin
      pad_active_q <= (half_width != '0);
      pad_count_q  <= half_width;
    end else if (pad_active_q) begin
      pad_active_q <= (pad_count_q != 3'd1);
      pad_count_q  <= pad_count_q - 1'b1;
    end
  end

  // Bin pair sums, low half first and the high half at the window input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      if (pad_active_q) begin
        pair_low_q    <= '0;
        pair_high_a_q <= '0;
        pair_high_b_q <= '0;
      end else begin
        pair_low_q    <= {1'b0, response_a[PairLowBits-1:0]} + {1'b0, response_b[PairLowBits-1:0]};
        pair_high_a_q <= response_a[BinBits-1:PairLowBits];
        pair_high_b_q <= response_b[BinBits-1:PairLowBits];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      for (int slot = 0; slot < WindowMax; slot++) begin
        window_q[slot] <= '0;
      end
    end else if (element_valid) begin
      window_q[0] <= element_value;
      for (int slot = 1; slot < WindowMax; slot++) begin
        window_q[slot] <= window_q[slot-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_index_q <= '0;
    end else if (pass_start) begin
      element_index_q <= '0;
    end else if (element_valid) begin
      element_index_q <= element_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_valid_s0 <= 1'b0;
      diff_valid_s1    <= 1'b0;
      moving_valid_s2  <= 1'b0;
      moving_valid_s3  <= 1'b0;
    end else begin
      element_valid_s0 <= element_valid && (state_q == StValley);
      diff_valid_s1    <= element_valid_s0;
      moving_valid_s2  <= diff_valid_s1;
      moving_valid_s3  <= moving_valid_s2;
    end
  end

  // The difference waits a cycle for the new element to land in slot 0, so that
  // both of its operands come from registers. Its high half follows a cycle later.
  always_ff @(posedge clk) begin
    if (element_valid) begin
      leaving_s0       <= leaving_value;
      element_index_s0 <= element_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (element_valid_s0) begin
      {diff_borrow_s1, diff_low_s1} <= {1'b0, window_q[0][MovingLowBits-1:0]}
                                     - {1'b0, leaving_s0[MovingLowBits-1:0]};
      element_high_s1 <= window_q[0][PairSumBits-1:MovingLowBits];
      leaving_high_s1 <= leaving_s0[PairSumBits-1:MovingLowBits];
      diff_index_s1 <= element_index_s0;
    end
  end

  // Moving sum, low half a cycle ahead of the high half with the carry between them
  logic [MovingLowBits:0] moving_low_sum;

  assign moving_low_sum = {1'b0, moving_low_s2} + {1'b0, diff_low_s1};

  always_ff @(posedge clk) begin
    if (pass_start) begin
      moving_low_s2   <= '0;
      moving_carry_s2 <= 1'b0;
    end else if (diff_valid_s1) begin
      {moving_carry_s2, moving_low_s2} <= moving_low_sum;
      diff_high_s2 <= MovingHighBits'(element_high_s1) - MovingHighBits'(leaving_high_s1)
                    - MovingHighBits'(diff_borrow_s1);
      moving_index_s2 <= diff_index_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      moving_high_s3 <= '0;
    end else if (moving_valid_s2) begin
      moving_high_s3  <= moving_high_s3 + diff_high_s2 + MovingHighBits'(moving_carry_s2);
      moving_low_s3   <= moving_low_s2;
      moving_index_s3 <= moving_index_s2;
    end
  end

  assign moving_sum_s3 = {moving_high_s3, moving_low_s3};
  assign center_index  = moving_index_s3 - (IndexBits + 1)'(half_width);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valley_sum_q   <= '0;
      valley_index_q <= '0;
      valley_found_q <= 1'b0;
    end else if (state_q == StRange) begin
      valley_found_q <= 1'b0;
      valley_index_q <= '0;
    end else if (moving_valid_s3 && (moving_index_s3 >= (IndexBits + 1)'(half_width))) begin
      if ((center_index >= {1'b0, search_low_q}) && (center_index <= {1'b0, search_high_q})
          && (!valley_found_q || (moving_sum_s3 < valley_sum_q))) begin
        valley_sum_q   <= moving_sum_s3;
        valley_index_q <= center_index[IndexBits-1:0];
        valley_found_q <= 1'b1;
      end
    end
  end

  assign valley_pass_done = (state_q == StValley) && moving_valid_s3
                          && (moving_index_s3 == {1'b0, level_count_q}
                                                 + (IndexBits + 1)'(half_width) - 1'b1);

  // ===========================================================================
  // Soft levels
  // ===========================================================================
  // verilator lint_off UNUSEDSIGNAL
  logic signed [WideLevelBits+IndexBits-1:0] valley_wide;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [              LevelBits-1:0] valley_q;
  logic signed [          WideLevelBits-1:0] soft_step_wide;
  logic signed [          WideLevelBits-1:0] soft_wide      [SoftCount];
  logic signed [              LevelBits-1:0] soft_q         [SoftCount];

  assign valley_wide = $signed(
      {1'b0, valley_index_q}
  ) * $signed(
      {1'b0, req_q.step}
  ) + (WideLevelBits + IndexBits)'(low_level_q);
  assign soft_step_wide = $signed({3'b000, req_q.soft_step});

  always_comb begin
    for (int k = 0; k < SoftCount; k++) begin
      soft_wide[k] = WideLevelBits'(valley_q) + WideLevelBits'(k - 3) * soft_step_wide;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valley_q <= '0;
    end else if (state_q == StSelect) begin
      valley_q <= (level_count_q == IndexBits'(1)) ? low_level_q : LevelBits'(valley_wide);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < SoftCount; k++) begin
        soft_q[k] <= '0;
      end
    end else if (state_q == StSoft) begin
      for (int k = 0; k < SoftCount; k++) begin
        if (soft_wide[k] < LevelMin) begin
          soft_q[k] <= LevelBits'(LevelMin);
        end else if (soft_wide[k] > LevelMax) begin
          soft_q[k] <= LevelBits'(LevelMax);
        end else begin
          soft_q[k] <= LevelBits'(soft_wide[k]);
        end
      end
    end
  end

  // ===========================================================================
  // Region pass
  // ===========================================================================
  logic signed [       LevelBits-1:0] region_level_q;
  logic                               region_valid_s1;
  logic        [      RegionBits-1:0] region_s1;
  logic        [         BinBits-1:0] region_a_s1;
  logic        [         BinBits-1:0] region_b_s1;
  logic        [      RegionBits-1:0] region_d;
  logic                               region_valid_s2;
  logic        [      RegionBits-1:0] region_s2;
  logic                               carry_a_s2;
  logic                               carry_b_s2;
  logic        [BinBits-1:SumLowBits] high_a_s2;
  logic        [BinBits-1:SumLowBits] high_b_s2;
  logic        [         SumBits-1:0] sum_a_q         [RegionCount];
  logic        [         SumBits-1:0] sum_b_q         [RegionCount];
  logic                               region_done_q;
  logic                               region_done_s2;

  always_comb begin
    region_d = '0;
    for (int k = 0; k < SoftCount; k++) begin
      if (soft_q[k] < region_level_q) begin
        region_d = region_d + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_level_q <= '0;
    end else if (pass_start) begin
      region_level_q <= low_level_q;
    end else if (response_valid && (state_q == StRegion)) begin
      region_level_q <= region_level_q + req_q.step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_valid_s1 <= 1'b0;
      region_done_q   <= 1'b0;
    end else begin
      region_valid_s1 <= response_valid && (state_q == StRegion);
      region_done_q   <= response_valid && (state_q == StRegion) && response_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_valid_s2 <= 1'b0;
      region_done_s2  <= 1'b0;
    end else begin
      region_valid_s2 <= region_valid_s1;
      region_done_s2  <= region_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (response_valid && (state_q == StRegion)) begin
      region_s1   <= response_above ? RegionBits'(RegionCount - 1) : region_d;
      region_a_s1 <= response_a;
      region_b_s1 <= response_b;
    end
  end

  // Region sums, low half first with its carry, high half a cycle later
  logic [SumLowBits:0] low_sum_a;
  logic [SumLowBits:0] low_sum_b;

  assign low_sum_a = {1'b0, sum_a_q[region_s1][SumLowBits-1:0]}
                   + {1'b0, region_a_s1[SumLowBits-1:0]};
  assign low_sum_b = {1'b0, sum_b_q[region_s1][SumLowBits-1:0]}
                   + {1'b0, region_b_s1[SumLowBits-1:0]};

  always_ff @(posedge clk) begin
    if (region_valid_s1) begin
      region_s2  <= region_s1;
      carry_a_s2 <= low_sum_a[SumLowBits];
      carry_b_s2 <= low_sum_b[SumLowBits];
      high_a_s2  <= region_a_s1[BinBits-1:SumLowBits];
      high_b_s2  <= region_b_s1[BinBits-1:SumLowBits];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < RegionCount; r++) begin
        sum_a_q[r] <= '0;
        sum_b_q[r] <= '0;
      end
    end else if (state_q == StSoft) begin
      for (int r = 0; r < RegionCount; r++) begin
        sum_a_q[r] <= '0;
        sum_b_q[r] <= '0;
      end
    end else begin
      if (region_valid_s1) begin
        sum_a_q[region_s1][SumLowBits-1:0] <= low_sum_a[SumLowBits-1:0];
        sum_b_q[region_s1][SumLowBits-1:0] <= low_sum_b[SumLowBits-1:0];
      end
      if (region_valid_s2) begin
        sum_a_q[region_s2][SumBits-1:SumLowBits] <= sum_a_q[region_s2][SumBits-1:SumLowBits]
            + (SumBits - SumLowBits)'(high_a_s2) + (SumBits - SumLowBits)'(carry_a_s2);
        sum_b_q[region_s2][SumBits-1:SumLowBits] <= sum_b_q[region_s2][SumBits-1:SumLowBits]
            + (SumBits - SumLowBits)'(high_b_s2) + (SumBits - SumLowBits)'(carry_b_s2);
      end
    end
  end

  // ===========================================================================
  // Log2 of the region sums, zero sums kept out of the converter
  // ===========================================================================
  logic [ConvTagBits-1:0] conv_index_q;
  logic                   conv_issue_done_q;
  logic [  ConvTagBits:0] conv_pending_q;
  logic                   conv_in_valid;
  logic [    SumBits-1:0] conv_in_value;
  logic                   conv_out_valid;
  logic [   Log2Bits-1:0] conv_out_log2;
  logic [ConvTagBits-1:0] conv_out_tag;
  logic [   Log2Bits-1:0] log_a_q           [RegionCount];
  logic [   Log2Bits-1:0] log_b_q           [RegionCount];

  assign conv_in_value = conv_index_q[ConvTagBits-1] ? sum_b_q[conv_index_q[RegionBits-1:0]]
                                                     : sum_a_q[conv_index_q[RegionBits-1:0]];
  assign conv_in_valid = (state_q == StConvert) && !conv_issue_done_q && (conv_in_value != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_index_q      <= '0;
      conv_issue_done_q <= 1'b0;
    end else if (state_q != StConvert) begin
      conv_index_q      <= '0;
      conv_issue_done_q <= 1'b0;
    end else if (!conv_issue_done_q) begin
      conv_index_q      <= conv_index_q + 1'b1;
      conv_issue_done_q <= (conv_index_q == ConvTagBits'(ConvCount - 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_pending_q <= '0;
    end else if (conv_in_valid != conv_out_valid) begin
      conv_pending_q <= conv_in_valid ? conv_pending_q + 1'b1 : conv_pending_q - 1'b1;
    end
  end

  ryg_log2 #(
      .TagBits(ConvTagBits)
  ) u_log2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (conv_in_valid),
      .in_value (conv_in_value),
      .in_tag   (conv_index_q),
      .out_valid(conv_out_valid),
      .out_log2 (conv_out_log2),
      .out_tag  (conv_out_tag)
  );

  always_ff @(posedge clk) begin
    if (conv_out_valid) begin
      if (conv_out_tag[ConvTagBits-1]) begin
        log_b_q[conv_out_tag[RegionBits-1:0]] <= conv_out_log2;
      end else begin
        log_a_q[conv_out_tag[RegionBits-1:0]] <= conv_out_log2;
      end
    end
  end

  // ===========================================================================
  // LLR with zero flags and saturation
  // ===========================================================================
  localparam logic signed [LlrDiffBits-1:0] LlrRound = LlrDiffBits'(1) <<< (Log2FracBits - LlrFracBits - 1);

  logic signed [LlrDiffBits-1:0] llr_diff   [RegionCount];
  logic signed [LlrDiffBits-1:0] llr_rounded[RegionCount];
  llr_result_t                   result_q;

  always_comb begin
    for (int r = 0; r < RegionCount; r++) begin
      llr_diff[r]    = $signed({1'b0, log_a_q[r]}) - $signed({1'b0, log_b_q[r]});
      llr_rounded[r] = (llr_diff[r] + LlrRound) >>> (Log2FracBits - LlrFracBits);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (sweep_llr_start && (state_q == StIdle)) begin
      result_q.valid <= 1'b0;
    end else if (state_q == StLlr) begin
      result_q.valley <= valley_q;
      for (int k = 0; k < SoftCount; k++) begin
        result_q.soft_level[k] <= soft_q[k];
      end
      for (int r = 0; r < RegionCount; r++) begin
        result_q.sum_a[r]  <= sum_a_q[r];
        result_q.sum_b[r]  <= sum_b_q[r];
        result_q.zero_a[r] <= (sum_a_q[r] == '0);
        result_q.zero_b[r] <= (sum_b_q[r] == '0);
        if ((sum_a_q[r] == '0) && (sum_b_q[r] == '0)) begin
          result_q.llr[r] <= '0;
        end else if (sum_b_q[r] == '0) begin
          result_q.llr[r] <= LlrPosSat;
        end else if (sum_a_q[r] == '0) begin
          result_q.llr[r] <= LlrNegSat;
        end else begin
          result_q.llr[r] <= LlrBits'(llr_rounded[r]);
        end
      end
      result_q.valid <= 1'b1;
    end
  end

  assign llr_wr_result   = result_q;
  assign llr_regs_result = result_q;

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  logic reads_idle;

  assign reads_idle = (outstanding_q == '0) && !read_fire && !hist_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= StIdle;
      req_q         <= '0;
      low_level_q   <= '0;
      level_count_q <= '0;
    end else if (sweep_unit_stop && (state_q != StIdle)) begin
      state_q <= StDrain;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (sweep_llr_start) begin
            req_q   <= sweep_llr_req;
            state_q <= StBase;
          end
        end
        StBase: begin
          low_level_q   <= LevelBits'(low_wide_d);
          level_count_q <= req_q.level_count;
          state_q       <= StPeakStart;
        end
        StPeakStart: begin
          state_q <= StPeak;
        end
        StPeak: begin
          if (response_valid && response_last) begin
            state_q <= StRange;
          end
        end
        StRange: begin
          state_q <= StValley;
        end
        StValley: begin
          if (valley_pass_done) begin
            state_q <= StSelect;
          end
        end
        StSelect: begin
          state_q <= StSoft;
        end
        StSoft: begin
          state_q <= StRegion;
        end
        StRegion: begin
          if (region_done_s2) begin
            state_q <= StConvert;
          end
        end
        StConvert: begin
          if (conv_issue_done_q && (conv_pending_q == '0) && !conv_out_valid) begin
            state_q <= StLlr;
          end
        end
        StLlr: begin
          state_q <= StIdle;
        end
        StDrain: begin
          if (reads_idle && (conv_pending_q == '0)) begin
            state_q <= StIdle;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // One-cycle states ahead of each pass restart the read and response counters
  assign pass_start = (state_q == StPeakStart) || (state_q == StRange) || (state_q == StSoft);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_sweep_done <= 1'b0;
    end else begin
      llr_sweep_done <= (state_q == StLlr) && !sweep_unit_stop;
    end
  end

  assign llr_regs_busy = (state_q != StIdle);

endmodule
