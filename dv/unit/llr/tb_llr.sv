// =============================================================================
// tb_llr.sv
// Log2 converter and LLR unit against NumPy vectors
// =============================================================================

module tb_llr;
  import ryg_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned HistLatency = 2;
  localparam real LlrTolerance = 1.0 / 16.0;
  localparam real Log2Scale = 65536.0;
  localparam real LlrScale = 256.0;

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL llr: cycle watchdog expired");
    end
  end

  // ===========================================================================
  // Converter under test
  // ===========================================================================
  logic                conv_in_valid;
  logic [ SumBits-1:0] conv_in_value;
  logic                conv_out_valid;
  logic [Log2Bits-1:0] conv_out_log2;
  logic [         3:0] conv_out_tag;

  ryg_log2 u_log2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (conv_in_valid),
      .in_value (conv_in_value),
      .in_tag   (4'd0),
      .out_valid(conv_out_valid),
      .out_log2 (conv_out_log2),
      .out_tag  (conv_out_tag)
  );

  // ===========================================================================
  // LLR unit under test and histogram stub
  // ===========================================================================
  logic                          stop;
  logic                          start;
  llr_req_t                      req;
  logic                          done;
  logic                          read_valid;
  logic                          read_ready;
  logic        [BinAddrBits-1:0] read_bin;
  logic                          data_valid;
  bin_pair_t                     data;
  llr_result_t                   result_wr;
  llr_result_t                   result_regs;
  logic                          busy;

  ryg_llr_valley u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sweep_unit_stop         (stop),
      .sweep_llr_start         (start),
      .sweep_llr_req           (req),
      .llr_sweep_done          (done),
      .llr_hist_read_valid     (read_valid),
      .hist_llr_read_ready     (read_ready),
      .llr_hist_read_bin       (read_bin),
      .hist_llr_read_data_valid(data_valid),
      .hist_llr_read_data      (data),
      .llr_wr_result           (result_wr),
      .llr_regs_result         (result_regs),
      .llr_regs_busy           (busy)
  );

  bin_pair_t                   bin_table  [BinCount + 1];
  logic      [HistLatency-1:0] pipe_valid;
  bin_pair_t                   pipe_data  [ HistLatency];

  always @(posedge clk) begin
    read_ready <= ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid[0] <= read_valid && read_ready;
      pipe_data[0]  <= bin_table[read_bin];
      for (int stage = 1; stage < HistLatency; stage++) begin
        pipe_valid[stage] <= pipe_valid[stage-1];
        pipe_data[stage]  <= pipe_data[stage-1];
      end
    end
  end

  assign data_valid = pipe_valid[HistLatency-1];
  assign data       = pipe_data[HistLatency-1];

  // ===========================================================================
  // Checks
  // ===========================================================================
  string cases_dir;
  int    failures;
  real   worst_log2_error;
  real   worst_llr_error;
  int    worst_cycles;

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic fail(string message);
    $display("FAIL llr: %s", message);
    failures++;
  endtask

  task automatic run_log2_vectors();
    int                 file;
    int                 count;
    logic [SumBits-1:0] value;
    real                exact;
    real                expected_queue[$];
    int                 sent;
    int                 received;
    real                error;

    file = $fopen({cases_dir, "/log2_vectors.txt"}, "r");
    if (file == 0) $fatal(1, "FAIL llr: cannot open log2_vectors.txt");
    void'($fscanf(file, "%d", count));
    sent     = 0;
    received = 0;
    while (received < count) begin
      @(negedge clk);
      conv_in_valid = 1'b0;
      if (sent < count) begin
        void'($fscanf(file, "%h %f", value, exact));
        conv_in_valid = 1'b1;
        conv_in_value = value;
        expected_queue.push_back(exact);
        sent++;
      end
      @(posedge clk);
      #1;
      if (conv_out_valid) begin
        error = abs_real(real'(conv_out_log2) / Log2Scale - expected_queue.pop_front());
        if (error > worst_log2_error) worst_log2_error = error;
        received++;
      end
    end
    @(negedge clk);
    conv_in_valid = 1'b0;
    $fclose(file);
    $display("log2: %0d values, largest error %.6f", count, worst_log2_error);
    if (worst_log2_error > LlrTolerance / 4.0) begin
      fail($sformatf("log2 error %.6f above %.6f", worst_log2_error, LlrTolerance / 4.0));
    end
  endtask

  task automatic run_case(int file, int index, bit with_stop);
    int                 start_level;
    int                 step;
    int                 count;
    int                 descending;
    int                 width;
    int                 soft_step;
    int                 level;
    logic [       31:0] a;
    logic [       31:0] b;
    int                 valley;
    int                 soft_expected[SoftCount];
    logic [SumBits-1:0] sum_a;
    logic [SumBits-1:0] sum_b;
    real                exact;
    int                 start_cycle;
    real                got;
    real                error;

    void'($fscanf(
        file, "%d %d %d %d %d %d", start_level, step, count, descending, width, soft_step
    ));
    for (int bin = 0; bin <= BinCount; bin++) bin_table[bin] = '0;
    for (int j = 0; j < count; j++) begin
      void'($fscanf(file, "%d %h %h", level, a, b));
      bin_table[level+128] = '{b: b, a: a};
    end
    void'($fscanf(file, "%h %h", a, b));
    bin_table[AboveBin] = '{b: b, a: a};

    @(negedge clk);
    req.set_index    = 1'b0;
    req.start_level  = LevelBits'(start_level);
    req.step         = LevelBits'(step);
    req.level_count  = LevelCountBits'(count);
    req.order        = descending ? OrderDescending : OrderAscending;
    req.valley_width = ValleyWidthCodeBits'(width);
    req.soft_step    = SoftStepBits'(soft_step);
    start            = 1'b1;
    start_cycle      = cycle;
    @(negedge clk);
    start = 1'b0;

    if (with_stop) begin
      repeat (count / 2 + 3) @(negedge clk);
      stop = 1'b1;
      @(negedge clk);
      stop = 1'b0;
      start_cycle = cycle;
      while (busy) begin
        @(negedge clk);
        if (cycle - start_cycle > 32) begin
          fail("busy longer than 32 cycles after stop");
          break;
        end
      end
      if (result_wr.valid) fail("result valid after stop");
    end else begin
      while (!done) @(negedge clk);
      if (cycle - start_cycle > worst_cycles) worst_cycles = cycle - start_cycle;
      if (count == BinCount) begin
        $display("llr pass of %0d levels: %0d cycles", count, cycle - start_cycle);
      end
    end

    void'($fscanf(file, "%d", valley));
    for (int k = 0; k < SoftCount; k++) void'($fscanf(file, "%d", soft_expected[k]));
    if (!with_stop) begin
      if (!result_wr.valid) fail($sformatf("case %0d: result not valid", index));
      if (result_wr !== result_regs) fail($sformatf("case %0d: register copy differs", index));
      if ($signed(result_wr.valley) != valley) begin
        fail($sformatf(
             "case %0d: valley %0d, expected %0d", index, $signed(result_wr.valley), valley));
      end
      for (int k = 0; k < SoftCount; k++) begin
        if ($signed(result_wr.soft_level[k]) != soft_expected[k]) begin
          fail($sformatf(
               "case %0d: soft level %0d is %0d, expected %0d",
               index,
               k,
               $signed(
                   result_wr.soft_level[k]
               ),
               soft_expected[k]
               ));
        end
      end
    end
    for (int r = 0; r < RegionCount; r++) begin
      void'($fscanf(file, "%h %h %f", sum_a, sum_b, exact));
      if (with_stop) continue;
      if (result_wr.sum_a[r] !== sum_a || result_wr.sum_b[r] !== sum_b) begin
        fail($sformatf(
             "case %0d: region %0d sums %h/%h, expected %h/%h",
             index,
             r,
             result_wr.sum_a[r],
             result_wr.sum_b[r],
             sum_a,
             sum_b
             ));
      end
      if (result_wr.zero_a[r] != (sum_a == '0) || result_wr.zero_b[r] != (sum_b == '0)) begin
        fail($sformatf("case %0d: region %0d zero flags", index, r));
      end
      if (sum_a == '0 && sum_b == '0) begin
        if (result_wr.llr[r] !== 16'h0000) fail($sformatf("case %0d: region %0d not 0", index, r));
      end else if (sum_b == '0) begin
        if (result_wr.llr[r] !== 16'h7FFF)
          fail($sformatf("case %0d: region %0d not +sat", index, r));
      end else if (sum_a == '0) begin
        if (result_wr.llr[r] !== 16'h8000)
          fail($sformatf("case %0d: region %0d not -sat", index, r));
      end else begin
        got   = real'($signed(result_wr.llr[r])) / LlrScale;
        error = abs_real(got - exact);
        if (error > worst_llr_error) worst_llr_error = error;
        if (error > LlrTolerance) begin
          fail($sformatf("case %0d: region %0d LLR %.5f, expected %.5f", index, r, got, exact));
        end
      end
    end
  endtask

  task automatic run_llr_cases();
    int file;
    int count;
    file = $fopen({cases_dir, "/llr_cases.txt"}, "r");
    if (file == 0) $fatal(1, "FAIL llr: cannot open llr_cases.txt");
    void'($fscanf(file, "%d", count));
    for (int index = 0; index < count; index++) begin
      run_case(file, index, 1'b0);
    end
    $fclose(file);

    // Stop in mid-pass, then the whole set again
    file = $fopen({cases_dir, "/llr_cases.txt"}, "r");
    void'($fscanf(file, "%d", count));
    run_case(file, 0, 1'b1);
    run_case(file, 1, 1'b0);
    $fclose(file);

    $display(
        "llr: %0d cases, largest LLR error %.6f (target at most %.4f), longest pass %0d cycles",
        count, worst_llr_error, LlrTolerance, worst_cycles);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("cases_dir=%s", cases_dir)) cases_dir = "dv/tests/cases";
    cycle            = 0;
    failures         = 0;
    worst_log2_error = 0.0;
    worst_llr_error  = 0.0;
    worst_cycles     = 0;
    rst_n            = 1'b0;
    conv_in_valid    = 1'b0;
    conv_in_value    = '0;
    start            = 1'b0;
    stop             = 1'b0;
    req              = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run_log2_vectors();
    run_llr_cases();

    if (failures != 0) $fatal(1, "FAIL llr: %0d mismatches", failures);
    $display("PASS llr");
    $finish;
  end

endmodule
