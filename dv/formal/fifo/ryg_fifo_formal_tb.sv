// =============================================================================
// ryg_fifo_formal_tb.sv
// Random stimulus for the FIFO proof wrapper
// =============================================================================

module ryg_fifo_formal_tb #(
    parameter int unsigned Width  = 4,
    parameter int unsigned Depth  = 3,
    parameter int unsigned Cycles = 40000,
    parameter int unsigned Seed   = 1
);

  logic             clk;
  logic             rst_n;
  logic             clear;
  logic             push_valid;
  logic [Width-1:0] push_data;
  logic             pop_ready;
  logic             track_request;
  logic             push_ready;
  logic             pop_valid;
  logic [Width-1:0] pop_data;
  logic             tracked_pop;

  ryg_fifo_formal #(
      .Width(Width),
      .Depth(Depth)
  ) u_formal (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .push_valid   (push_valid),
      .push_data    (push_data),
      .pop_ready    (pop_ready),
      .track_request(track_request),
      .push_ready   (push_ready),
      .pop_valid    (pop_valid),
      .pop_data     (pop_data),
      .tracked_pop  (tracked_pop)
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
  // Push and pop rates change every 256 cycles so that the FIFO spends time
  // both full and empty. Inputs change on the falling edge.
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned tracked_words = 0;
  int unsigned full_cycles = 0;
  int unsigned empty_cycles = 0;
  int unsigned resets = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n         = 1'b0;
    clear         = 1'b0;
    push_valid    = 1'b0;
    push_data     = '0;
    pop_ready     = 1'b0;
    track_request = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 256) == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      @(negedge clk);
      rst_n = ($urandom_range(4999) != 0);
      resets += int'(!rst_n);
      clear         = ($urandom_range(199) == 0);
      push_valid    = chance(push_percent);
      push_data     = Width'($urandom());
      pop_ready     = chance(pop_percent);
      track_request = chance(30);
    end

    $write("ryg_fifo_formal_tb Width=%0d Depth=%0d: %0d cycles, %0d tracked words, ", Width, Depth,
           Cycles, tracked_words);
    $display("%0d full, %0d empty, %0d resets", full_cycles, empty_cycles, resets);
    if ((tracked_words < 100) || (full_cycles == 0) || (empty_cycles == 0)) begin
      $fatal(1, "ryg_fifo_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      tracked_words <= tracked_words + int'(tracked_pop);
      full_cycles   <= full_cycles + int'(!push_ready);
      empty_cycles  <= empty_cycles + int'(!pop_valid);
    end
  end

endmodule
