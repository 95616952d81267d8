// =============================================================================
// ryg_apb_regs_formal_tb.sv
// Random stimulus for the register file proof wrapper
// =============================================================================

module ryg_apb_regs_formal_tb
  import ryg_pkg::*;
#(
    parameter int unsigned Cycles = 300000,
    parameter int unsigned Seed   = 1
);

  logic                         clk;
  logic                         rst_n;
  logic                         master_rst_n;
  logic                         start_request;
  logic                         write;
  logic       [ApbAddrBits-1:0] addr;
  logic       [ApbDataBits-1:0] wdata;
  logic       [            3:0] strb;
  logic                         sweep_ready;
  logic                         sweep_halt;
  logic                         post_request;
  logic                         hist_ready;
  logic                         hist_data_request;
  set_state_e [   SetCount-1:0] set_state;
  logic                         restore_pending;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic                         push_seen;
  logic                         refused_push_seen;

  ryg_apb_regs_formal u_formal (
      .clk              (clk),
      .rst_n            (rst_n),
      .master_rst_n     (master_rst_n),
      .start_request    (start_request),
      .write            (write),
      .addr             (addr),
      .wdata            (wdata),
      .strb             (strb),
      .sweep_ready      (sweep_ready),
      .sweep_halt       (sweep_halt),
      .post_request     (post_request),
      .hist_ready       (hist_ready),
      .hist_data_request(hist_data_request),
      .set_state        (set_state),
      .restore_pending  (restore_pending),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .push_seen        (push_seen),
      .refused_push_seen(refused_push_seen)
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
  // Addresses are drawn from every region of the map, mostly aligned and with
  // full strobes. CMD writes are mostly pushes, so the queue fills and pushes
  // are refused. Inputs change on the falling edge.
  int unsigned transfers = 0;
  int unsigned errors = 0;
  int unsigned pushes = 0;
  int unsigned refused_pushes = 0;
  int unsigned resets = 0;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [ApbAddrBits-1:0] draw_addr();
    logic [ApbAddrBits-1:0] a;
    case ($urandom_range(
        9
    ))
      0, 1, 2: a = 16'h0008;
      3:       a = ApbAddrBits'($urandom_range(16'h0090));
      4:       a = 16'h0100 + ApbAddrBits'($urandom_range(16'h40));
      5:       a = 16'h0400 + ApbAddrBits'($urandom_range(16'h120));
      6:       a = 16'h0800 + ApbAddrBits'($urandom_range(16'h220));
      7:       a = 16'h1000 + ApbAddrBits'($urandom_range(16'h1000));
      8:       a = 16'h0080 + ApbAddrBits'($urandom_range(16'h10));
      default: a = ApbAddrBits'($urandom());
    endcase
    if (chance(90)) begin
      a[1:0] = 2'b00;
    end
    return a;
  endfunction

  function automatic logic [ApbDataBits-1:0] draw_data(logic [ApbAddrBits-1:0] a);
    if (a != 16'h0008) begin
      return $urandom();
    end
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: return 32'h1;
      4:          return 32'h1 << $urandom_range(7);
      5:          return 32'h1 << $urandom_range(31);
      6:          return 32'h0;
      7:          return (32'h1 << $urandom_range(7)) | (32'h1 << $urandom_range(31));
      default:    return $urandom();
    endcase
  endfunction

  initial begin
    void'($urandom(Seed));
    rst_n             = 1'b0;
    master_rst_n      = 1'b0;
    start_request     = 1'b0;
    write             = 1'b0;
    addr              = '0;
    wdata             = '0;
    strb              = '0;
    sweep_ready       = 1'b0;
    sweep_halt        = 1'b0;
    post_request      = 1'b0;
    hist_ready        = 1'b0;
    hist_data_request = 1'b0;
    set_state         = '{default: SetFree};
    restore_pending   = 1'b0;
    repeat (3) @(negedge clk);
    master_rst_n = 1'b1;
    rst_n        = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (!rst_n) begin
        rst_n = chance(30);
      end else begin
        rst_n = ($urandom_range(9999) != 0);
      end
      resets += int'(!rst_n);
      start_request     = chance(70);
      write             = chance(60);
      addr              = draw_addr();
      wdata             = draw_data(addr);
      strb              = chance(92) ? 4'hF : 4'($urandom());
      sweep_ready       = chance(20);
      sweep_halt        = ($urandom_range(1999) == 0);
      post_request      = chance(3);
      hist_ready        = chance(50);
      hist_data_request = chance(40);
      set_state         = {set_state_e'($urandom_range(3)), set_state_e'($urandom_range(3))};
      restore_pending   = ($urandom_range(7) == 0);
    end

    $write("ryg_apb_regs_formal_tb: %0d cycles, %0d transfers, %0d PSLVERR, ", Cycles, transfers,
           errors);
    $display("%0d pushes, %0d refused pushes, %0d resets", pushes, refused_pushes, resets);
    if ((transfers < 10000) || (errors < 1000) || (pushes < 500) || (refused_pushes < 100)) begin
      $fatal(1, "ryg_apb_regs_formal_tb: stimulus too weak");
    end
    $display("PASS %m");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      transfers      <= transfers + int'(apb_pready);
      errors         <= errors + int'(apb_pslverr);
      pushes         <= pushes + int'(push_seen);
      refused_pushes <= refused_pushes + int'(refused_push_seen);
    end
  end

endmodule
