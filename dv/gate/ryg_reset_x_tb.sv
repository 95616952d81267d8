// =============================================================================
// ryg_reset_x_tb.sv
// Netlist reset from unknown state, control outputs checked
// =============================================================================

`timescale 1ns / 1ps

module ryg_reset_x_tb;

  import ryg_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned SyncCycles = 2;
  localparam int unsigned IdleCycles = 400;
  localparam int unsigned ApbTimeout = 64;
  localparam logic [ApbAddrBits-1:0] IdAddr = 16'h0000;
  localparam logic [ApbDataBits-1:0] IdValue = 32'h5259_4752;

  logic                         clk;
  logic                         rst_n;
  logic                         apb_psel;
  logic                         apb_penable;
  logic                         apb_pwrite;
  logic       [ApbAddrBits-1:0] apb_paddr;
  logic       [ApbDataBits-1:0] apb_pwdata;
  logic       [            3:0] apb_pstrb;
  logic       [            2:0] apb_pprot;
  logic       [ApbDataBits-1:0] apb_prdata;
  logic                         apb_pready;
  logic                         apb_pslverr;
  logic                         irq;
  logic                         phy_cmd_valid;
  logic                         phy_cmd_ready;
  phy_entry_t                   phy_cmd_entry;
  logic                         phy_flush;
  logic                         phy_data_valid;
  logic                         phy_data_ready;
  logic       [   BeatBits-1:0] phy_data;
  logic                         phy_data_last;
  logic       [  AxiIdBits-1:0] axi_awid;
  logic       [AxiAddrBits-1:0] axi_awaddr;
  logic       [ AxiLenBits-1:0] axi_awlen;
  logic       [            2:0] axi_awsize;
  logic       [            1:0] axi_awburst;
  logic       [            3:0] axi_awcache;
  logic       [            2:0] axi_awprot;
  logic                         axi_awvalid;
  logic                         axi_awready;
  logic       [AxiDataBits-1:0] axi_wdata;
  logic       [            7:0] axi_wstrb;
  logic                         axi_wlast;
  logic                         axi_wvalid;
  logic                         axi_wready;
  logic       [  AxiIdBits-1:0] axi_bid;
  logic       [            1:0] axi_bresp;
  logic                         axi_bvalid;
  logic                         axi_bready;
  logic       [  AxiIdBits-1:0] axi_arid;
  logic       [AxiAddrBits-1:0] axi_araddr;
  logic       [ AxiLenBits-1:0] axi_arlen;
  logic       [            2:0] axi_arsize;
  logic       [            1:0] axi_arburst;
  logic       [            3:0] axi_arcache;
  logic       [            2:0] axi_arprot;
  logic                         axi_arvalid;
  logic                         axi_arready;
  logic       [  AxiIdBits-1:0] axi_rid;
  logic       [AxiDataBits-1:0] axi_rdata;
  logic       [            1:0] axi_rresp;
  logic                         axi_rlast;
  logic                         axi_rvalid;
  logic                         axi_rready;

  ryg_rls_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_prdata    (apb_prdata),
      .apb_pready    (apb_pready),
      .apb_pslverr   (apb_pslverr),
      .irq           (irq),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_ready (phy_cmd_ready),
      .phy_cmd_entry (phy_cmd_entry),
      .phy_flush     (phy_flush),
      .phy_data_valid(phy_data_valid),
      .phy_data_ready(phy_data_ready),
      .phy_data      (phy_data),
      .phy_data_last (phy_data_last),
      .axi_awid      (axi_awid),
      .axi_awaddr    (axi_awaddr),
      .axi_awlen     (axi_awlen),
      .axi_awsize    (axi_awsize),
      .axi_awburst   (axi_awburst),
      .axi_awcache   (axi_awcache),
      .axi_awprot    (axi_awprot),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_wdata     (axi_wdata),
      .axi_wstrb     (axi_wstrb),
      .axi_wlast     (axi_wlast),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_bid       (axi_bid),
      .axi_bresp     (axi_bresp),
      .axi_bvalid    (axi_bvalid),
      .axi_bready    (axi_bready),
      .axi_arid      (axi_arid),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_arsize    (axi_arsize),
      .axi_arburst   (axi_arburst),
      .axi_arcache   (axi_arcache),
      .axi_arprot    (axi_arprot),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_rid       (axi_rid),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (axi_rresp),
      .axi_rlast     (axi_rlast),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #8 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic apb_pready;
    logic apb_pslverr;
    logic irq;
    logic phy_cmd_valid;
    logic phy_flush;
    logic phy_data_ready;
    logic axi_awvalid;
    logic axi_wvalid;
    logic axi_bready;
    logic axi_arvalid;
    logic axi_rready;
  } control_t;

  // Values in reset from the interface specification, section Reset, which
  // gives none for apb_pslverr
  localparam control_t ResetValues = '{phy_flush: 1'b1, default: 1'b0};
  localparam control_t ResetMask = '{apb_pslverr: 1'b0, default: 1'b1};

  control_t    control;
  int unsigned unknown_cycles = 0;
  int unsigned wrong_reset_cycles = 0;
  int unsigned checked_cycles = 0;
  bit          released = 1'b0;
  bit          in_reset = 1'b0;

  assign control = '{
          apb_pready: apb_pready,
          apb_pslverr: apb_pslverr,
          irq: irq,
          phy_cmd_valid: phy_cmd_valid,
          phy_flush: phy_flush,
          phy_data_ready: phy_data_ready,
          axi_awvalid: axi_awvalid,
          axi_wvalid: axi_wvalid,
          axi_bready: axi_bready,
          axi_arvalid: axi_arvalid,
          axi_rready: axi_rready
      };

  // Sampled at the falling edge, half a cycle after the outputs change
  always @(negedge clk) begin
    if (in_reset && ($isunknown(control) || ((control & ResetMask) !== ResetValues))) begin
      wrong_reset_cycles++;
      $display("reset_x: time %0t: control outputs %b in reset, expected %b", $time, control,
               ResetValues);
    end
    if (released) begin
      checked_cycles++;
      if ($isunknown(control)) begin
        unknown_cycles++;
        $display("reset_x: time %0t: control outputs %b not known", $time, control);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  logic        [ApbDataBits-1:0] read_data;
  bit                            read_error;
  int unsigned                   wait_cycles;

  initial begin
    rst_n          = 1'bx;
    apb_psel       = 1'b0;
    apb_penable    = 1'b0;
    apb_pwrite     = 1'b0;
    apb_paddr      = '0;
    apb_pwdata     = '0;
    apb_pstrb      = '0;
    apb_pprot      = '0;
    phy_cmd_ready  = 1'b0;
    phy_data_valid = 1'b0;
    phy_data       = '0;
    phy_data_last  = 1'b0;
    axi_awready    = 1'b0;
    axi_wready     = 1'b0;
    axi_bid        = '0;
    axi_bresp      = '0;
    axi_bvalid     = 1'b0;
    axi_arready    = 1'b0;
    axi_rid        = '0;
    axi_rdata      = '0;
    axi_rresp      = '0;
    axi_rlast      = 1'b0;
    axi_rvalid     = 1'b0;

    // Reset from unknown state
    @(posedge clk);
    #1 rst_n = 1'b0;
    @(posedge clk);
    in_reset = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (SyncCycles) @(posedge clk);
    #1 in_reset = 1'b0;
    released = 1'b1;

    // Idle inputs
    repeat (IdleCycles) @(posedge clk);

    // One register read
    #1 apb_psel = 1'b1;
    apb_paddr = IdAddr;
    @(posedge clk);
    #1 apb_penable = 1'b1;
    wait_cycles = 0;
    @(posedge clk);
    while (apb_pready !== 1'b1 && wait_cycles < ApbTimeout) begin
      wait_cycles++;
      @(posedge clk);
    end
    read_data  = apb_prdata;
    read_error = apb_pslverr;
    #1 apb_psel = 1'b0;
    apb_penable = 1'b0;
    repeat (4) @(posedge clk);

    $display("reset_x: %0d cycles checked, %0d with unknown control outputs, %0d wrong in reset",
             checked_cycles, unknown_cycles, wrong_reset_cycles);
    if (wait_cycles >= ApbTimeout) begin
      $error("reset_x: the ID read got no apb_pready in %0d cycles", ApbTimeout);
    end else if (read_error !== 1'b0 || read_data !== IdValue) begin
      $error("reset_x: the ID read gave %h with pslverr %b, expected %h", read_data, read_error,
             IdValue);
    end else if (unknown_cycles != 0 || wrong_reset_cycles != 0 || checked_cycles == 0) begin
      $error("reset_x: control outputs were unknown or wrong");
    end else begin
      $display("PASS ryg_reset_x_tb");
    end
    $finish;
  end

endmodule
