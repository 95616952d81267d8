// =============================================================================
// tb_sweep_tests.svh
// Directed and random jobs of the sweep controller testbench
// =============================================================================

// -----------------------------------------------------------------------------
// Histogram orders
// -----------------------------------------------------------------------------
function automatic void test_orders();
  desc_t d;

  d              = base_desc();
  d.level_count  = 9'd1;
  d.repeat_count = 5'd1;
  d.page_count   = 16'd1;
  d.start_offset = 8'sd0;
  add_case("ascending 1 level 1 repeat 1 page", d, StatusOk);

  d              = base_desc();
  d.level_count  = 9'd2;
  d.repeat_count = 5'd3;
  d.page_count   = 16'd3;
  d.start_offset = -8'sd128;
  d.step         = 8'd255;
  add_case("ascending -128 to +127 3 repeats 3 pages", d, StatusOk);

  d              = base_desc();
  d.level_count  = 9'd256;
  d.repeat_count = 5'd1;
  d.page_count   = 16'd1;
  d.start_offset = -8'sd128;
  d.step         = 8'd1;
  add_case("ascending 256 levels", d, StatusOk);

  d              = base_desc();
  d.order        = OrderDescending;
  d.level_count  = 9'd256;
  d.repeat_count = 5'd1;
  d.page_count   = 16'd1;
  d.start_offset = 8'sd127;
  d.step         = 8'd1;
  add_case("descending 256 levels", d, StatusOk);

  d              = base_desc();
  d.order        = OrderDescending;
  d.level_count  = 9'd2;
  d.repeat_count = 5'd3;
  d.page_count   = 16'd3;
  d.start_offset = 8'sd127;
  d.step         = 8'd255;
  add_case("descending +127 to -128 3 repeats 3 pages", d, StatusOk);

  d              = base_desc();
  d.level_count  = 9'd1;
  d.repeat_count = 5'd3;
  d.page_count   = 16'd3;
  add_case("ascending 1 level 3 repeats 3 pages", d, StatusOk);

  d              = base_desc();
  d.order        = OrderDescending;
  d.level_count  = 9'd1;
  d.repeat_count = 5'd1;
  d.page_count   = 16'd3;
  d.start_offset = -8'sd128;
  add_case("descending 1 level 3 pages at -128", d, StatusOk);

  d              = base_desc();
  d.order        = OrderDescending;
  d.level_count  = 9'd256;
  d.repeat_count = 5'd3;
  d.page_count   = 16'd3;
  d.start_offset = 8'sd127;
  d.step         = 8'd1;
  seq_delay_max  = 1;
  dlt_delay_max  = 2;
  add_case("descending 256 levels 3 repeats 3 pages", d, StatusOk);
  set_defaults();

  d              = base_desc();
  d.level_count  = 9'd16;
  d.repeat_count = 5'd16;
  d.page_count   = 16'd2;
  d.start_offset = -8'sd60;
  d.step         = 8'd8;
  add_case("ascending 16 repeats", d, StatusOk);

  // Every read is presented in the cycle after the previous one is taken
  d                      = base_desc();
  d.level_count          = 9'd16;
  d.repeat_count         = 5'd2;
  d.page_count           = 16'd3;
  d.capture.read_records = 1'b0;
  check_back_to_back     = 1'b1;
  dlt_delay_max          = 0;
  add_case("ascending back to back", d, StatusOk);

  d.order        = OrderDescending;
  d.start_offset = 8'sd60;
  add_case("descending back to back", d, StatusOk);
  set_defaults();
endfunction

// -----------------------------------------------------------------------------
// Level table index of every mode
// -----------------------------------------------------------------------------
function automatic void test_level_select();
  desc_t d;
  cell_mode_e modes[4];
  int levels[4];

  modes[0]  = ModeSlc;
  modes[1]  = ModeMlc;
  modes[2]  = ModeTlc;
  modes[3]  = ModeQlc;
  levels[0] = 1;
  levels[1] = 3;
  levels[2] = 7;
  levels[3] = 15;

  for (int i = 0; i < LevelEntries; i++) begin
    level_table[i].min_offset = 8'(-100 + i);
    level_table[i].max_offset = 8'(100 - i);
  end
  for (int m = 0; m < 4; m++) begin
    for (int level = 0; level < levels[m]; level += (levels[m] > 3) ? 3 : 1) begin
      d              = base_desc();
      d.mode         = modes[m];
      d.level_index  = 4'(level);
      d.page_count   = 16'd1;
      d.level_count  = 9'd3;
      d.repeat_count = 5'd1;
      add_case($sformatf("mode %0d level %0d", m, level), d, StatusOk);
    end
    d             = base_desc();
    d.mode        = modes[m];
    d.level_index = 4'(levels[m] - 1);
    d.page_count  = 16'd1;
    add_case($sformatf("mode %0d last level", m), d, StatusOk);
  end
  set_defaults();
endfunction

// -----------------------------------------------------------------------------
// Bisecting order
// -----------------------------------------------------------------------------
function automatic void test_bisect();
  desc_t d;

  d              = base_desc();
  d.order        = OrderBisecting;
  d.repeat_count = 5'd1;
  d.page_count   = 16'd1;
  d.start_offset = 8'sd0;
  d.step         = 8'd64;
  add_case("bisect 1 repeat 1 page", d, StatusOk);

  // Reaches the target exactly at offset 15
  d.step          = 8'd16;
  d.bisect_target = 18'd1500;
  add_case("bisect target met exactly", d, StatusOk);

  d              = base_desc();
  d.order        = OrderBisecting;
  d.repeat_count = 5'd3;
  d.page_count   = 16'd3;
  d.start_offset = 8'sd0;
  d.step         = 8'd100;
  add_case("bisect 3 repeats 3 pages", d, StatusOk);

  d.step = 8'd1;
  add_case("bisect step 1", d, StatusOk);

  d.step = 8'd255;
  add_case("bisect step 255 clamped", d, StatusOk);

  d.step = 8'd128;
  d.capture.read_records = 1'b0;
  add_case("bisect step 128 without records", d, StatusOk);

  // Clamped at -128, the same level is read again
  d               = base_desc();
  d.order         = OrderBisecting;
  d.repeat_count  = 5'd1;
  d.page_count    = 16'd2;
  d.start_offset  = -8'sd128;
  d.step          = 8'd4;
  d.bisect_target = 18'd0;
  add_case("bisect floor at -128", d, StatusOk);

  // Never reached, clamped at +127
  d.start_offset  = 8'sd127;
  d.bisect_target = 18'h3FFFF;
  d.repeat_count  = 5'd3;
  add_case("bisect ceiling at +127 not found", d, StatusOk);

  // Narrow vendor limits
  level_table[0].min_offset = -8'sd10;
  level_table[0].max_offset = 8'sd12;
  d                         = base_desc();
  d.order                   = OrderBisecting;
  d.repeat_count            = 5'd2;
  d.page_count              = 16'd3;
  d.start_offset            = 8'sd0;
  d.step                    = 8'd64;
  d.bisect_target           = 18'd500;
  add_case("bisect clamped to the level limits", d, StatusOk);
  d.start_offset = -8'sd10;
  add_case("bisect start at min_offset", d, StatusOk);
  d.start_offset = 8'sd12;
  add_case("bisect start at max_offset", d, StatusOk);
  set_defaults();

  // Per-page thresholds, 16 repeats with repeat noise
  d               = base_desc();
  d.order         = OrderBisecting;
  d.repeat_count  = 5'd16;
  d.page_count    = 16'd4;
  d.start_offset  = 8'sd10;
  d.step          = 8'd40;
  d.bisect_target = 18'd2000;
  cond_gain       = 40;
  add_case("bisect 16 repeats 4 pages", d, StatusOk);
  set_defaults();
endfunction

// -----------------------------------------------------------------------------
// Capture options, pacing and backpressure
// -----------------------------------------------------------------------------
function automatic void test_capture();
  desc_t d;

  d                   = base_desc();
  d.page_count        = 16'd3;
  d.capture.classify  = 1'b1;
  d.capture.llr       = 1'b1;
  d.capture.hist_dump = 1'b1;
  d.capture.hold      = 1'b1;
  add_case("classify llr dump hold", d, StatusOk);

  d                = base_desc();
  d.page_count     = 16'd3;
  d.capture.window = 1'b1;
  d.page_beats     = 12'd356;
  d.window_start   = 12'd100;
  add_case("window at the last start", d, StatusOk);

  d.capture.read_records = 1'b0;
  add_case("window without records", d, StatusOk);

  d.capture.window = 1'b0;
  add_case("no page block", d, StatusOk);

  d                  = base_desc();
  hist_saturated_cfg = 1'b1;
  add_case("saturated set", d, StatusOk);
  set_defaults();

  // Short pages against a slow writer fill the record slots
  d              = base_desc();
  d.level_count  = 9'd1;
  d.repeat_count = 5'd1;
  d.page_count   = 16'd12;
  page_ready_pct = 5;
  seq_delay_max  = 0;
  dlt_delay_max  = 0;
  add_case("slow page records", d, StatusOk);
  set_defaults();

  d                  = base_desc();
  d.page_count       = 16'd5;
  d.capture.classify = 1'b1;
  fetch_ready_pct    = 8;
  add_case("slow fetch", d, StatusOk);
  set_defaults();

  d                 = base_desc();
  hist_block_cycles = 200;
  add_case("set granted late", d, StatusOk);
  set_defaults();

  d               = base_desc();
  job_ready_delay = 5;
  add_case("writer slow on the job end", d, StatusOk);
  set_defaults();

  d                  = base_desc();
  d.page_count       = 16'd3;
  d.row              = 24'hFF_FF00;
  d.row_stride       = 24'h00_0180;
  d.ref_base         = 48'hFFFF_FFFF_E000;
  d.result_base      = 48'hFFFF_FFFF_0000;
  d.capture.classify = 1'b1;
  d.capture.window   = 1'b1;
  add_case("row and addresses wrap", d, StatusOk);
endfunction

// -----------------------------------------------------------------------------
// Descriptor checks
// -----------------------------------------------------------------------------
function automatic void test_invalid();
  desc_t d;

  d = base_desc();
  d.mode = ModeSlc;
  d.level_index = 4'd1;
  add_case("invalid SLC level 1", d, StatusInvalid);
  d = base_desc();
  d.mode = ModeMlc;
  d.level_index = 4'd3;
  add_case("invalid MLC level 3", d, StatusInvalid);
  d = base_desc();
  d.mode = ModeTlc;
  d.level_index = 4'd7;
  add_case("invalid TLC level 7", d, StatusInvalid);
  d = base_desc();
  d.mode = ModeQlc;
  d.level_index = 4'd15;
  add_case("invalid QLC level 15", d, StatusInvalid);
  d = base_desc();
  d.order = OrderReserved;
  add_case("invalid order 3", d, StatusInvalid);
  d = base_desc();
  d.page_count = 16'd0;
  add_case("invalid pages 0", d, StatusInvalid);
  d = base_desc();
  d.page_beats = 12'd0;
  add_case("invalid page_beats 0", d, StatusInvalid);
  d = base_desc();
  d.level_count = 9'd0;
  add_case("invalid levels 0", d, StatusInvalid);
  d = base_desc();
  d.repeat_count = 5'd0;
  add_case("invalid repeat 0", d, StatusInvalid);
  d = base_desc();
  d.step = 8'd0;
  add_case("invalid step 0", d, StatusInvalid);
  d = base_desc();
  d.page_beats = 12'd2561;
  add_case("invalid page_beats 2561", d, StatusInvalid);
  d = base_desc();
  d.page_beats = 12'd2560;
  d.page_count = 16'd1;
  add_case("valid page_beats 2560", d, StatusOk);
  d = base_desc();
  d.level_count = 9'd257;
  d.step = 8'd1;
  d.start_offset = -8'sd128;
  add_case("invalid levels 257", d, StatusInvalid);
  d = base_desc();
  d.repeat_count = 5'd17;
  add_case("invalid repeat 17", d, StatusInvalid);
  d = base_desc();
  d.order = OrderBisecting;
  d.repeat_count = 5'd17;
  add_case("invalid bisect repeat 17", d, StatusInvalid);
  d = base_desc();
  d.order = OrderBisecting;
  d.level_count = 9'd0;
  add_case("invalid bisect levels 0", d, StatusInvalid);
  d = base_desc();
  d.start_offset = 8'sd0;
  d.step = 8'd255;
  d.level_count = 9'd256;
  add_case("invalid last offset far beyond +127", d, StatusInvalid);

  // Ascending range: last level at max_offset is the limit
  level_table[0].min_offset = -8'sd20;
  level_table[0].max_offset = 8'sd10;
  d = base_desc();
  d.level_count = 9'd7;
  d.page_count = 16'd1;
  add_case("valid ascending last at max_offset", d, StatusOk);
  d.level_count = 9'd8;
  add_case("invalid ascending last above max_offset", d, StatusInvalid);
  d.level_count  = 9'd2;
  d.start_offset = -8'sd21;
  add_case("invalid ascending start below min_offset", d, StatusInvalid);
  d.start_offset = 8'sd11;
  d.level_count  = 9'd1;
  add_case("invalid ascending start above max_offset", d, StatusInvalid);
  set_defaults();
  d = base_desc();
  d.start_offset = 8'sd100;
  d.step = 8'd9;
  d.level_count = 9'd4;
  add_case("valid ascending last at +127", d, StatusOk);
  d.step = 8'd10;
  add_case("invalid ascending last above +127", d, StatusInvalid);

  // Descending range
  level_table[0].min_offset = -8'sd20;
  level_table[0].max_offset = 8'sd20;
  d = base_desc();
  d.order = OrderDescending;
  d.start_offset = 8'sd20;
  d.step = 8'd5;
  d.level_count = 9'd9;
  d.page_count = 16'd1;
  add_case("valid descending last at min_offset", d, StatusOk);
  d.level_count = 9'd10;
  add_case("invalid descending last below min_offset", d, StatusInvalid);
  d.level_count  = 9'd2;
  d.start_offset = 8'sd21;
  add_case("invalid descending start above max_offset", d, StatusInvalid);
  d.start_offset = -8'sd21;
  d.level_count  = 9'd1;
  add_case("invalid descending start below min_offset", d, StatusInvalid);
  set_defaults();
  d = base_desc();
  d.order = OrderDescending;
  d.start_offset = -8'sd98;
  d.step = 8'd10;
  d.level_count = 9'd4;
  add_case("valid descending last at -128", d, StatusOk);
  d.level_count = 9'd5;
  add_case("invalid descending last below -128", d, StatusInvalid);

  // Bisecting start
  level_table[0].min_offset = -8'sd20;
  level_table[0].max_offset = 8'sd20;
  d = base_desc();
  d.order = OrderBisecting;
  d.start_offset = -8'sd21;
  add_case("invalid bisect start below min_offset", d, StatusInvalid);
  d.start_offset = 8'sd21;
  add_case("invalid bisect start above max_offset", d, StatusInvalid);
  d.start_offset = 8'sd20;
  d.level_count = 9'd256;
  d.step = 8'd255;
  add_case("valid bisect ignores the level span", d, StatusOk);
  set_defaults();

  // Window position
  d = base_desc();
  d.capture.window = 1'b1;
  d.page_beats = 12'd300;
  d.window_start = 12'd45;
  add_case("invalid window past the page", d, StatusInvalid);
  d.window_start = 12'd44;
  d.page_count   = 16'd1;
  add_case("valid window at the page end", d, StatusOk);
  d = base_desc();
  d.page_beats = 12'd300;
  d.window_start = 12'd4000;
  add_case("valid window_start ignored without window", d, StatusOk);

  // Capture combinations
  d = base_desc();
  d.capture.llr = 1'b1;
  add_case("invalid llr without classify", d, StatusInvalid);
  d = base_desc();
  d.order = OrderBisecting;
  d.capture.window = 1'b1;
  add_case("invalid bisect with window", d, StatusInvalid);
  d = base_desc();
  d.order = OrderBisecting;
  d.capture.hist_dump = 1'b1;
  add_case("invalid bisect with hist_dump", d, StatusInvalid);
  d = base_desc();
  d.order = OrderBisecting;
  d.capture.classify = 1'b1;
  add_case("invalid bisect with classify", d, StatusInvalid);
  d = base_desc();
  d.order = OrderBisecting;
  d.capture.classify = 1'b1;
  d.capture.llr = 1'b1;
  add_case("invalid bisect with llr", d, StatusInvalid);
  d = base_desc();
  d.order = OrderBisecting;
  d.capture.hold = 1'b1;
  add_case("invalid bisect with hold", d, StatusInvalid);

  // Alignment
  d = base_desc();
  d.result_base[2:0] = 3'd4;
  add_case("invalid result_base alignment", d, StatusInvalid);
  d = base_desc();
  d.capture.classify = 1'b1;
  d.ref_base[0] = 1'b1;
  add_case("invalid ref_base alignment", d, StatusInvalid);
  d = base_desc();
  d.capture.classify = 1'b1;
  d.ref_stride[1] = 1'b1;
  add_case("invalid ref_stride alignment", d, StatusInvalid);
  d = base_desc();
  d.ref_base[2] = 1'b1;
  d.ref_stride[0] = 1'b1;
  add_case("valid reference alignment ignored without classify", d, StatusOk);
endfunction

// -----------------------------------------------------------------------------
// Errors
// -----------------------------------------------------------------------------
function automatic void test_errors();
  desc_t d;

  d          = base_desc();
  error_kind = ErrTimeout;
  error_at   = 5;
  add_case("sequencer timeout on read 5", d, StatusPhyTimeout);

  error_kind = ErrRestoreStart;
  add_case("restore timeout at job start", d, StatusPhyTimeout, 1'b1);

  error_kind = ErrRestoreEnd;
  add_case("restore timeout at job end", d, StatusPhyTimeout, 1'b1);

  error_kind = ErrLength;
  error_at   = 4;
  add_case("length error on read 4", d, StatusPhyLength);

  d.order        = OrderBisecting;
  d.page_count   = 16'd3;
  d.repeat_count = 5'd1;
  d.start_offset = 8'sd0;
  d.step         = 8'd32;
  error_at       = 9;
  add_case("bisect length error on read 9", d, StatusPhyLength);

  d                  = base_desc();
  d.page_count       = 16'd3;
  d.capture.classify = 1'b1;
  d.capture.llr      = 1'b1;
  error_kind         = ErrFetch;
  error_at           = 2;
  add_case("fetch error on map 2", d, StatusAxiReadError);

  error_kind = ErrFetchThenTimeout;
  add_case("fetch error then timeout", d, StatusAxiReadError);

  error_kind        = ErrLengthThenAbort;
  error_at          = 3;
  stop_drain_cycles = 12;
  add_case("length error then abort", d, StatusAborted);
  set_defaults();

  d                 = base_desc();
  hist_block_cycles = 100000;
  error_kind        = ErrRestoreStart;
  add_case("restore timeout while the set is awaited", d, StatusPhyTimeout, 1'b1);
  set_defaults();
endfunction

// -----------------------------------------------------------------------------
// Abort at every stage, idle within the specification's limit
// -----------------------------------------------------------------------------
function automatic void test_aborts();
  desc_t d;

  d                  = base_desc();
  d.page_count       = 16'd3;
  d.capture.classify = 1'b1;
  d.capture.llr      = 1'b1;

  abort_kind         = AbortAtTake;
  add_case("abort as the job is taken", d, StatusAborted);

  for (int cycles = 1; cycles <= 16; cycles++) begin
    abort_kind = AbortAfterTake;
    abort_at   = cycles;
    add_case($sformatf("abort %0d cycles after the take", cycles), d, StatusAborted);
  end

  abort_kind = AbortAtStart;
  add_case("abort at the start request", d, StatusAborted);

  abort_kind = AbortAtRead;
  abort_at   = 7;
  add_case("abort at read 7", d, StatusAborted);

  abort_kind = AbortAtEnd;
  add_case("abort at the end request", d, StatusAborted);

  abort_kind = AbortAtLlr;
  add_case("abort during the LLR pass", d, StatusAborted);

  // The writer takes no page record until the abort, so the record slots fill
  abort_kind         = AbortAfterTake;
  abort_at           = 300;
  page_ready_pct     = 0;
  d.level_count      = 9'd2;
  d.repeat_count     = 5'd1;
  d.page_count       = 16'd16;
  d.capture.llr      = 1'b0;
  d.capture.classify = 1'b0;
  add_case("abort with page records held", d, StatusAborted);
  set_defaults();

  d                 = base_desc();
  hist_block_cycles = 100000;
  abort_kind        = AbortAfterTake;
  abort_at          = 80;
  add_case("abort while the set is awaited", d, StatusAborted);
  set_defaults();

  d              = base_desc();
  d.order        = OrderBisecting;
  d.page_count   = 16'd3;
  d.start_offset = 8'sd0;
  d.step         = 8'd64;
  abort_kind     = AbortAtRead;
  abort_at       = 3;
  add_case("bisect abort at read 3", d, StatusAborted);
  abort_at = 12;
  add_case("bisect abort at read 12", d, StatusAborted);
  set_defaults();
endfunction

// -----------------------------------------------------------------------------
// Reset in mid-job, then a job offered as the reset ends
// -----------------------------------------------------------------------------
function automatic void test_reset();
  desc_t d;

  d                  = base_desc();
  d.page_count       = 16'd3;
  d.capture.classify = 1'b1;
  reset_after_reads  = 5;
  add_case("reset after read 5", d, StatusOk);
  set_defaults();
  add_case("job right after the reset", d, StatusOk);

  d                 = base_desc();
  d.order           = OrderBisecting;
  d.start_offset    = 8'sd0;
  d.step            = 8'd64;
  reset_after_reads = 3;
  add_case("bisect reset after read 3", d, StatusOk);
  set_defaults();
  add_case("bisect job right after the reset", d, StatusOk);
endfunction

// -----------------------------------------------------------------------------
// Random valid jobs
// -----------------------------------------------------------------------------
function automatic void test_random();
  desc_t d;
  int    index;
  int    low;
  int    high;
  int    span;
  int    levels;

  for (int job = 0; job < 60; job++) begin
    set_defaults();
    d                             = base_desc();
    d.mode                        = cell_mode_e'(rnd(4));
    d.level_index                 = 4'(rnd(32'(mode_level_count(d.mode))));
    d.order                       = order_e'(rnd(3));
    d.target                      = 2'(rnd(4));
    index                         = level_base(d.mode) + int'(d.level_index);
    low                           = -128 + int'(rnd(60));
    high                          = 127 - int'(rnd(60));
    level_table[index].min_offset = 8'(low);
    level_table[index].max_offset = 8'(high);
    level_table[index].polarity   = 1'(rnd(2));
    d.step                        = 8'(1 + rnd(30));
    span                          = (high - low) / int'(d.step);
    levels                        = 1 + int'(rnd(32'(span < 24 ? span + 1 : 24)));
    d.level_count                 = 9'(levels);
    d.repeat_count                = 5'(1 + rnd(4));
    d.page_count                  = 16'(1 + rnd(4));
    d.page_beats                  = 12'(256 + rnd(2305));
    d.window_start                = 12'(rnd(32'(int'(d.page_beats) - 255)));
    d.row                         = 24'(rnd(32'h100_0000));
    d.row_stride                  = 24'(rnd(32'h100_0000));
    d.bisect_target               = 18'(rnd(6000));
    d.result_base                 = {16'(rnd(65536)), 16'(rnd(65536)), 16'(rnd(8192)) << 3};
    d.ref_base                    = {16'(rnd(65536)), 16'(rnd(65536)), 16'(rnd(8192)) << 3};
    d.ref_stride                  = 32'(rnd(32'h10000)) << 3;
    if (d.order == OrderAscending) begin
      d.start_offset = 8'(low + int'(rnd(32'(high - low - (levels - 1) * int'(d.step) + 1))));
    end else if (d.order == OrderDescending) begin
      d.start_offset = 8'(high - int'(rnd(32'(high - low - (levels - 1) * int'(d.step) + 1))));
    end else begin
      d.start_offset = 8'(low + int'(rnd(32'(high - low + 1))));
    end
    d.capture = '0;
    d.capture.read_records = 1'(rnd(2));
    if (d.order != OrderBisecting) begin
      d.capture.window    = 1'(rnd(2));
      d.capture.hist_dump = 1'(rnd(2));
      d.capture.classify  = 1'(rnd(2));
      d.capture.llr       = d.capture.classify && 1'(rnd(2));
      d.capture.hold      = 1'(rnd(2));
    end
    for (int p = 0; p < 4; p++) cond_threshold[p] = low + int'(rnd(32'(high - low + 1)));
    cond_slope      = 1 + int'(rnd(400));
    cond_gain       = int'(rnd(50));
    seq_delay_max   = int'(rnd(6));
    dlt_delay_max   = int'(rnd(10));
    page_ready_pct  = 20 + int'(rnd(81));
    fetch_ready_pct = 20 + int'(rnd(81));
    job_ready_delay = int'(rnd(3));
    add_case($sformatf("random %0d order %0d", job, d.order), d, StatusOk);
  end
  set_defaults();
endfunction

// -----------------------------------------------------------------------------
// A further abort around the flush of an earlier stop
// -----------------------------------------------------------------------------
// The abort is written so that it takes effect the given number of cycles
// after the first flush request. The flush cycle is the cycle after that
// request, so 1 meets the flush cycle and serves the abort by that flush,
// while 2 finds the job live after it and asks for a flush of its own.
function automatic void test_abort_meetings();
  desc_t d;

  d                  = base_desc();
  d.page_count       = 16'd3;
  d.capture.classify = 1'b1;

  abort_kind         = AbortAtRead;
  abort_at           = 7;
  for (int cycles = 1; cycles <= 3; cycles++) begin
    abort_after_stop = cycles;
    add_case($sformatf("abort %0d cycles after the flush request of an abort", cycles), d,
             StatusAborted);
  end
  set_defaults();

  d.capture.classify = 1'b1;
  error_kind         = ErrTimeout;
  error_at           = 5;
  for (int cycles = 1; cycles <= 2; cycles++) begin
    abort_after_stop = cycles;
    add_case($sformatf("abort %0d cycles after the flush request of a timeout", cycles), d,
             StatusAborted);
  end

  error_kind = ErrLength;
  error_at   = 4;
  abort_after_stop = 1;
  add_case("abort in the flush cycle of a length error", d, StatusAborted);

  error_kind = ErrFetch;
  error_at   = 2;
  add_case("abort in the flush cycle of a map read error", d, StatusAborted);
  set_defaults();
endfunction
