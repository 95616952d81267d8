// =============================================================================
// ryg_seq_handshake_formal_tb.sv
// Random stimulus for the sequencer handshake proof wrapper
// =============================================================================

module ryg_seq_handshake_formal_tb
  import ryg_pkg::*;
#(
    parameter int unsigned Cycles = 200000,
    parameter int unsigned Seed   = 1
);

  logic                              clk;
  logic                              rst_n;
  logic                              table_write_valid;
  table_write_t                      table_write;
  logic                              table_read_valid;
  table_write_t                      table_read;
  logic         [              31:0] watchdog;
  logic                              request_new;
  seq_req_t                          request_value;
  logic         [LevelEntryBits-1:0] level_select;
  logic                              stop;
  logic                              phy_ready;
  logic                              credit_offer;
  logic                              burst_busy;
  logic                              beat;
  logic                              restore_discard;
  logic                              phy_valid;
  phy_entry_t                        phy_entry;
  logic                              phy_flush;
  logic                              dout_start;
  logic                              dout_waited;
  logic                              withdrawn;

  ryg_seq_handshake_formal u_formal (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_write_valid(table_write_valid),
      .table_write      (table_write),
      .table_read_valid (table_read_valid),
      .table_read       (table_read),
      .watchdog         (watchdog),
      .request_new      (request_new),
      .request_value    (request_value),
      .level_select     (level_select),
      .stop             (stop),
      .phy_ready        (phy_ready),
      .credit_offer     (credit_offer),
      .burst_busy       (burst_busy),
      .beat             (beat),
      .restore_discard  (restore_discard),
      .phy_valid        (phy_valid),
      .phy_entry        (phy_entry),
      .phy_flush        (phy_flush),
      .dout_start       (dout_start),
      .dout_waited      (dout_waited),
      .withdrawn        (withdrawn)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Templates are written with many DOUT entries, so that reads, level
  // changes and restores all present DOUTs. Weights change every 1,024 cycles.
  // Inputs change on the falling edge.
  int unsigned ready_percent;
  int unsigned credit_percent;
  int unsigned write_percent;
  int unsigned stop_range;
  int unsigned entries = 0;
  int unsigned douts = 0;
  int unsigned dout_waits = 0;
  int unsigned withdrawals = 0;
  int unsigned resets = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic table_write_t draw_write();
    table_write_t write;
    write.table_sel = table_sel_e'($urandom_range(2));
    write.index     = TemplateIndexBits'($urandom());
    write.word      = chance(50);
    write.data      = $urandom();
    if (write.table_sel == TableTemplate) begin
      if (chance(30)) begin
        write.data[15:12] = 4'(TplDout);
      end else if (chance(10)) begin
        write.data[15:12] = 4'(TplEnd);
      end else begin
        write.data[15:12] = 4'(1 + $urandom_range(8));
      end
    end else if (write.table_sel == TableLevel) begin
      write.index = TemplateIndexBits'($urandom_range(LevelEntries - 1));
    end else begin
      write.index = TemplateIndexBits'($urandom_range(ModeCount - 1));
    end
    return write;
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n             = 1'b0;
    table_write_valid = 1'b0;
    table_write       = '0;
    table_read_valid  = 1'b0;
    table_read        = '0;
    watchdog          = '0;
    request_new       = 1'b0;
    request_value     = '0;
    level_select      = '0;
    stop              = 1'b0;
    phy_ready         = 1'b0;
    credit_offer      = 1'b0;
    burst_busy        = 1'b0;
    beat              = 1'b0;
    restore_discard   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Tables first
    for (int unsigned entry = 0; entry < 600; entry++) begin
      @(negedge clk);
      table_write_valid = 1'b1;
      table_write       = draw_write();
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 1024) == 0) begin
        ready_percent  = 20 + $urandom_range(80);
        credit_percent = $urandom_range(100);
        write_percent  = $urandom_range(3);
        stop_range     = 50 + $urandom_range(1000);
      end
      @(negedge clk);
      rst_n = ($urandom_range(19999) != 0);
      resets += int'(!rst_n);
      stop              = ($urandom_range(stop_range) == 0);

      table_write_valid = chance(write_percent);
      table_write       = draw_write();
      table_read_valid  = chance(5);
      table_read        = draw_write();
      watchdog          = chance(90) ? '0 : 32'($urandom_range(64));

      request_new       = chance(50);
      for (int unsigned word = 0; word < ($bits(seq_req_t) + 31) / 32; word++) begin
        request_value[word*32+:32] = $urandom();
      end
      request_value.op = seq_op_e'($urandom_range(2));
      level_select     = LevelEntryBits'($urandom_range(LevelEntries - 1));

      phy_ready        = chance(ready_percent);
      credit_offer     = chance(credit_percent);
      burst_busy       = chance(20);
      beat             = chance(20);
      restore_discard  = ($urandom_range(499) == 0);
    end

    $write("ryg_seq_handshake_formal_tb: %0d cycles, %0d entries, %0d DOUT transfers, ", Cycles,
           entries, douts);
    $display("%0d DOUT wait cycles, %0d withdrawn entries, %0d resets", dout_waits, withdrawals,
             resets);
    if ((entries < 20000) || (douts < 2000) || (dout_waits < 2000) || (withdrawals < 50)) begin
      $fatal(1, "ryg_seq_handshake_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      entries     <= entries + int'(phy_valid && phy_ready);
      douts       <= douts + int'(dout_start);
      dout_waits  <= dout_waits + int'(dout_waited);
      withdrawals <= withdrawals + int'(withdrawn);
    end
  end

endmodule
