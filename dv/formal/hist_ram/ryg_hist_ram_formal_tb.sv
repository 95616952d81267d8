// =============================================================================
// ryg_hist_ram_formal_tb.sv
// Random stimulus for the histogram set proof wrapper
// =============================================================================

module ryg_hist_ram_formal_tb
  import ryg_pkg::*;
#(
    parameter int unsigned Cycles = 400000,
    parameter int unsigned Seed   = 1
);

  logic                              clk;
  logic                              rst_n;
  logic                              stop;
  logic                              abort;
  logic                              acquire_request;
  logic                              hold;
  logic                              drain_request;
  logic                              release_request;
  logic            [   SetCount-1:0] regs_release;
  logic                              update_request;
  logic            [BinAddrBits-1:0] update_bin;
  logic                              llr_request;
  logic            [BinAddrBits-1:0] llr_bin;
  logic                              wr_request;
  logic            [BinAddrBits-1:0] wr_bin;
  logic                              regs_request;
  hist_host_addr_t                   regs_addr;
  set_state_e      [   SetCount-1:0] set_state;
  logic                              set_owned;
  logic                              set_ready;
  logic                              acquire_seen;
  logic                              held_release_seen;

  ryg_hist_ram_formal u_formal (
      .clk              (clk),
      .rst_n            (rst_n),
      .stop             (stop),
      .abort            (abort),
      .acquire_request  (acquire_request),
      .hold             (hold),
      .drain_request    (drain_request),
      .release_request  (release_request),
      .regs_release     (regs_release),
      .update_request   (update_request),
      .update_bin       (update_bin),
      .llr_request      (llr_request),
      .llr_bin          (llr_bin),
      .wr_request       (wr_request),
      .wr_bin           (wr_bin),
      .regs_request     (regs_request),
      .regs_addr        (regs_addr),
      .set_state        (set_state),
      .set_owned        (set_owned),
      .set_ready        (set_ready),
      .acquire_seen     (acquire_seen),
      .held_release_seen(held_release_seen)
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
  // Job ends and releases are rare enough that most sets finish their clear
  // and take updates, and frequent enough that both sets are HELD at times.
  // Inputs change on the falling edge.
  int unsigned acquires = 0;
  int unsigned held_releases = 0;
  int unsigned ready_cycles = 0;
  int unsigned both_held_cycles = 0;
  int unsigned drain_cycles = 0;
  int unsigned resets = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n           = 1'b0;
    stop            = 1'b0;
    abort           = 1'b0;
    acquire_request = 1'b0;
    hold            = 1'b0;
    drain_request   = 1'b0;
    release_request = 1'b0;
    regs_release    = '0;
    update_request  = 1'b0;
    update_bin      = '0;
    llr_request     = 1'b0;
    llr_bin         = '0;
    wr_request      = 1'b0;
    wr_bin          = '0;
    regs_request    = 1'b0;
    regs_addr       = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = ($urandom_range(49999) != 0);
      resets += int'(!rst_n);
      stop            = ($urandom_range(2999) == 0);
      abort           = ($urandom_range(4999) == 0);
      acquire_request = chance(5);
      hold            = chance(50);
      drain_request   = ($urandom_range(399) == 0);
      release_request = ($urandom_range(599) == 0);
      regs_release    = SetCount'(($urandom_range(499) == 0) ? $urandom_range(3) : 0);
      update_request  = chance(40);
      update_bin      = BinAddrBits'($urandom());
      llr_request     = chance(40);
      llr_bin         = BinAddrBits'($urandom());
      wr_request      = chance(40);
      wr_bin          = BinAddrBits'($urandom());
      regs_request    = chance(30);
      regs_addr       = hist_host_addr_t'($urandom());
    end

    $write("ryg_hist_ram_formal_tb: %0d cycles, %0d acquires, %0d HELD releases, ", Cycles,
           acquires, held_releases);
    $display("%0d ready, %0d DRAIN, %0d both HELD, %0d resets", ready_cycles, drain_cycles,
             both_held_cycles, resets);
    if ((acquires < 200) || (held_releases < 20) || (ready_cycles < 10000) ||
        (drain_cycles < 1000) || (both_held_cycles < 1000)) begin
      $fatal(1, "ryg_hist_ram_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      acquires <= acquires + int'(acquire_seen);
      held_releases <= held_releases + int'(held_release_seen);
      ready_cycles <= ready_cycles + int'(set_ready);
      drain_cycles <= drain_cycles + int'((set_state[0] == SetDrain) || (set_state[1] == SetDrain));
      both_held_cycles <= both_held_cycles + int'((set_state[0] == SetHeld) &&
                                                  (set_state[1] == SetHeld));
    end
  end

endmodule
