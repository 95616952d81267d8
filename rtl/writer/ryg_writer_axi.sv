// =============================================================================
// ryg_writer_axi.sv
// Burst buffer and AXI4 write channels
// =============================================================================

module ryg_writer_axi
  import ryg_pkg::*;
#(
    localparam int unsigned LenBits = $clog2(AxiBurstMax)
) (
    input logic clk,
    input logic rst_n,
    input logic stop,

    // Beats and burst commands from the arbiter
    input  logic                   buffer_beat_valid,
    output logic                   buffer_beat_ready,
    input  logic [   BeatBits-1:0] buffer_beat_data,
    input  logic                   buffer_beat_last,
    input  logic                   buffer_burst_valid,
    output logic                   buffer_burst_ready,
    input  logic [AxiAddrBits-1:0] buffer_burst_addr,
    input  logic [    LenBits-1:0] buffer_burst_len,

    // Write address
    output logic [  AxiIdBits-1:0] axi_awid,
    output logic [AxiAddrBits-1:0] axi_awaddr,
    output logic [ AxiLenBits-1:0] axi_awlen,
    output logic [            2:0] axi_awsize,
    output logic [            1:0] axi_awburst,
    output logic [            3:0] axi_awcache,
    output logic [            2:0] axi_awprot,
    output logic                   axi_awvalid,
    input  logic                   axi_awready,

    // Write data
    output logic [AxiDataBits-1:0] axi_wdata,
    output logic [            7:0] axi_wstrb,
    output logic                   axi_wlast,
    output logic                   axi_wvalid,
    input  logic                   axi_wready,

    // Write response
    input  logic [AxiIdBits-1:0] axi_bid,
    input  logic [          1:0] axi_bresp,
    input  logic                 axi_bvalid,
    output logic                 axi_bready,

    output logic response_error,
    output logic idle
);

  // ---------------------------------------------------------------------------
  // Sizes and fixed fields
  // ---------------------------------------------------------------------------
  localparam int unsigned BufferBeats = 32;
  localparam int unsigned CommandDepth = 4;
  localparam int unsigned OutstandingMax = 8;
  localparam int unsigned OutstandingBits = $clog2(OutstandingMax + 1);
  localparam int unsigned CreditBits = $clog2(OutstandingMax * AxiBurstMax + 1);
  localparam int unsigned BufferCountBits = $clog2(BufferBeats + 1);
  localparam int unsigned CommandCountBits = $clog2(CommandDepth + 1);

  localparam logic [2:0] SizeEightBytes = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam int unsigned RespErrorBit = 1;

  typedef struct packed {
    logic                last;
    logic [BeatBits-1:0] data;
  } buffer_beat_t;

  typedef struct packed {
    logic [AxiAddrBits-1:0] addr;
    logic [LenBits-1:0]     len;
  } command_t;

  // ---------------------------------------------------------------------------
  // Beat buffer and command queue
  // ---------------------------------------------------------------------------
  // A burst's command enters the queue with its last beat, so AW is only ever
  // offered for a burst that is whole in the buffer.
  buffer_beat_t                        beat_push;
  buffer_beat_t                        beat_head;
  logic                                beat_head_valid;
  logic                                beat_pop;
  logic         [ BufferCountBits-1:0] beat_count;
  logic                                beat_clear;
  command_t                            command_push;
  command_t                            command_head;
  logic                                command_valid;
  logic                                command_pop;
  logic         [CommandCountBits-1:0] command_count;
  logic                                aw_valid_q;
  logic         [     AxiAddrBits-1:0] aw_addr_q;
  logic         [         LenBits-1:0] aw_len_q;
  logic         [ OutstandingBits-1:0] outstanding_q;
  logic         [      CreditBits-1:0] w_credit_q;
  logic                                w_valid_q;
  logic         [        BeatBits-1:0] w_data_q;
  logic                                w_last_q;
  logic                                aw_load;
  logic                                b_fire;

  assign beat_push.last    = buffer_beat_last;
  assign beat_push.data    = buffer_beat_data;
  assign command_push.addr = buffer_burst_addr;
  assign command_push.len  = buffer_burst_len;

  // Beats behind the issued bursts are dropped on a stop
  assign beat_clear = stop && !aw_valid_q && (w_credit_q == '0);

  ryg_fifo #(
      .Width($bits(buffer_beat_t)),
      .Depth(BufferBeats)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (beat_clear),
      .push_valid(buffer_beat_valid),
      .push_ready(buffer_beat_ready),
      .push_data (beat_push),
      .pop_valid (beat_head_valid),
      .pop_ready (beat_pop),
      .pop_data  (beat_head),
      .count     (beat_count)
  );

  ryg_fifo #(
      .Width($bits(command_t)),
      .Depth(CommandDepth)
  ) u_command_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (stop),
      .push_valid(buffer_burst_valid),
      .push_ready(buffer_burst_ready),
      .push_data (command_push),
      .pop_valid (command_valid),
      .pop_ready (command_pop),
      .pop_data  (command_head),
      .count     (command_count)
  );

  // ---------------------------------------------------------------------------
  // Write address
  // ---------------------------------------------------------------------------
  assign aw_load = command_valid && !stop && (!aw_valid_q || axi_awready)
                 && (outstanding_q != OutstandingBits'(OutstandingMax));
  assign command_pop = aw_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= command_head.addr;
      aw_len_q   <= command_head.len;
    end else if (axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign axi_awid    = '0;
  assign axi_awaddr  = aw_addr_q;
  assign axi_awlen   = AxiLenBits'(aw_len_q);
  assign axi_awsize  = SizeEightBytes;
  assign axi_awburst = BurstIncr;
  assign axi_awcache = CacheBufferable;
  assign axi_awprot  = '0;
  assign axi_awvalid = aw_valid_q;

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // The credit takes a burst's beats when its AW is loaded, so W does not wait
  // for AWREADY, which a slave may hold until it has seen the data. W never
  // runs past the burst on AW, whose AWVALID holds until it is accepted.
  assign beat_pop = beat_head_valid && (w_credit_q != '0) && (!w_valid_q || axi_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_credit_q <= '0;
      w_valid_q  <= 1'b0;
      w_data_q   <= '0;
      w_last_q   <= 1'b0;
    end else begin
      if (aw_load || beat_pop) begin
        w_credit_q <= w_credit_q + (aw_load ? CreditBits'(command_head.len) + 1'b1 : '0)
                    - CreditBits'(beat_pop);
      end

      if (beat_pop) begin
        w_valid_q <= 1'b1;
        w_data_q  <= beat_head.data;
        w_last_q  <= beat_head.last;
      end else if (axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign axi_wdata = w_data_q;
  assign axi_wstrb = '1;
  assign axi_wlast = w_last_q;
  assign axi_wvalid = w_valid_q;

  // ---------------------------------------------------------------------------
  // Write response
  // ---------------------------------------------------------------------------
  // bready follows the synchronized reset, so it is high from the first cycle
  // out of reset.
  assign axi_bready = rst_n;
  assign b_fire = axi_bvalid && axi_bready;
  assign response_error = b_fire && axi_bresp[RespErrorBit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (aw_load != b_fire) begin
      outstanding_q <= aw_load ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign idle = !aw_valid_q && (outstanding_q == '0) && (w_credit_q == '0) && !w_valid_q
              && !beat_head_valid && !command_valid;

  logic unused_inputs;
  assign unused_inputs = ^{axi_bid, beat_count, command_count};

endmodule
