// =============================================================================
// ryg_ref_fetch.sv
// Class map fetch over AXI read and two map buffers
// =============================================================================

module ryg_ref_fetch
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sweep_unit_stop,

    // Load requests
    input  logic       sweep_fetch_req_valid,
    output logic       fetch_sweep_req_ready,
    input  fetch_req_t sweep_fetch_req,
    output logic       fetch_sweep_error,

    // Class map buffers
    output logic [              1:0] fetch_dlt_map_ready,
    input  logic                     dlt_fetch_class_read_valid,
    input  logic                     dlt_fetch_class_read_buffer,
    input  logic [PairIndexBits-1:0] dlt_fetch_class_read_addr,
    output logic [ClassWordBits-1:0] fetch_dlt_class_read_data,
    input  logic                     dlt_fetch_map_release,
    input  logic                     dlt_fetch_map_release_buffer,

    // AXI4 read address
    output logic [  AxiIdBits-1:0] axi_arid,
    output logic [AxiAddrBits-1:0] axi_araddr,
    output logic [ AxiLenBits-1:0] axi_arlen,
    output logic [            2:0] axi_arsize,
    output logic [            1:0] axi_arburst,
    output logic [            3:0] axi_arcache,
    output logic [            2:0] axi_arprot,
    output logic                   axi_arvalid,
    input  logic                   axi_arready,

    // AXI4 read data
    input  logic [  AxiIdBits-1:0] axi_rid,
    input  logic [AxiDataBits-1:0] axi_rdata,
    input  logic [            1:0] axi_rresp,
    input  logic                   axi_rlast,
    input  logic                   axi_rvalid,
    output logic                   axi_rready,

    output logic fetch_regs_busy
);

  // ---------------------------------------------------------------------------
  // Sizes and encodings
  // ---------------------------------------------------------------------------
  localparam int unsigned BufferCount = 2;
  localparam int unsigned LaneCount = ClassWordBits / AxiDataBits;
  localparam int unsigned LaneBits = $clog2(LaneCount);
  localparam int unsigned WordIndexBits = PairIndexBits + LaneBits;
  localparam int unsigned BufferDepth = PageStatePairs;
  localparam int unsigned BeatByteBits = $clog2(AxiDataBits / 8);
  localparam int unsigned BurstBits = $clog2(AxiBurstMax + 1);
  localparam int unsigned LineBeatBits = $clog2(AxiBurstMax);
  localparam int unsigned LineBits = LineBeatBits + BeatByteBits;
  localparam int unsigned LineLowBits = 20;
  localparam int unsigned LineHighLsb = LineBits + LineLowBits;
  localparam int unsigned OutstandingMax = 4;
  localparam int unsigned OutstandingBits = $clog2(OutstandingMax + 1);

  localparam logic [2:0] ArSize = 3'(BeatByteBits);
  localparam logic [1:0] ArBurstIncr = 2'b01;
  localparam logic [3:0] ArCacheBufferable = 4'b0011;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef logic [WordIndexBits-1:0] word_index_t;
  typedef logic [AxiAddrBits-1:LineHighLsb] line_high_t;

  typedef struct packed {
    logic buffer;
    logic last;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Buffer states
  logic        [    BufferCount-1:0]                    loading_q;
  logic        [    BufferCount-1:0]                    loading_d;
  logic        [    BufferCount-1:0]                    ready_q;
  logic        [    BufferCount-1:0]                    ready_d;
  logic        [    BufferCount-1:0]                    failed_q;
  logic        [    BufferCount-1:0]                    failed_d;
  logic        [    BufferCount-1:0]                    free_d;
  logic                                                 request_ready_q;
  logic                                                 request_fire;
  logic                                                 error_q;
  logic                                                 error_d;
  logic                                                 error_now;
  logic                                                 error_pulse_q;
  logic                                                 busy_q;

  // Read address issue
  logic        [    BufferCount-1:0][  AxiAddrBits-1:0] load_addr_q;
  line_high_t  [    BufferCount-1:0]                    load_high_next_q;
  logic        [    BufferCount-1:0][  AxiAddrBits-1:0] load_next_addr;
  logic        [    BufferCount-1:0]                    load_line_carry;
  word_index_t [    BufferCount-1:0]                    load_left_q;
  logic                                                 ar_buffer_q;
  logic                                                 ar_valid_q;
  logic        [    AxiAddrBits-1:0]                    ar_addr_q;
  logic        [     AxiLenBits-1:0]                    ar_len_q;
  logic                                                 ar_fire;
  logic                                                 ar_load;
  word_index_t                                          ar_next_left;
  logic        [      BurstBits-1:0]                    ar_line_room;
  logic        [      BurstBits-1:0]                    ar_beats;
  logic        [OutstandingBits-1:0]                    outstanding_d;
  logic        [OutstandingBits-1:0]                    discard_q;
  logic        [OutstandingBits-1:0]                    discard_d;

  // Burst order
  logic                                                 burst_push_ready;
  logic        [OutstandingBits-1:0]                    burst_count;
  logic                                                 burst_pop_valid;
  burst_t                                               burst_head;
  logic                                                 burst_pop;

  // Read data
  logic                                                 r_ready;
  logic                                                 r_valid_s1_q;
  logic        [    AxiDataBits-1:0]                    r_data_s1_q;
  logic                                                 r_error_s1_q;
  logic                                                 r_last_s1_q;
  logic                                                 r_discard;
  logic                                                 r_store;
  logic                                                 r_load_done;
  word_index_t [    BufferCount-1:0]                    write_word_q;

  // Buffer RAMs and read port
  logic        [    BufferCount-1:0]                    ram_write;
  logic        [    BufferCount-1:0]                    ram_read;
  logic        [    BufferCount-1:0][PairIndexBits-1:0] ram_addr;
  logic        [    BufferCount-1:0][ClassWordBits-1:0] ram_read_data;
  logic        [  ClassWordBits-1:0]                    ram_write_data;
  logic        [    BufferCount-1:0][ClassWordBits-1:0] ram_write_mask;
  logic                                                 read_valid_s1_q;
  logic                                                 read_buffer_s1_q;
  logic        [  ClassWordBits-1:0]                    class_data_q;

  // ---------------------------------------------------------------------------
  // Buffer states
  // ---------------------------------------------------------------------------
  // A stop frees both buffers, and a request taken in the same cycle still
  // starts its load, because its transfer has happened.
  assign request_fire = sweep_fetch_req_valid && request_ready_q;

  always_comb begin
    loading_d = loading_q;
    ready_d   = ready_q;
    failed_d  = failed_q;

    if (dlt_fetch_map_release) begin
      ready_d[dlt_fetch_map_release_buffer] = 1'b0;
    end
    if (error_now) begin
      failed_d[burst_head.buffer] = 1'b1;
    end
    if (r_load_done) begin
      loading_d[burst_head.buffer] = 1'b0;
      ready_d[burst_head.buffer]   = !failed_q[burst_head.buffer] && !r_error_s1_q;
    end

    if (sweep_unit_stop) begin
      loading_d = '0;
      ready_d   = '0;
      failed_d  = '0;
    end

    if (request_fire) begin
      loading_d[sweep_fetch_req.buffer] = 1'b1;
      ready_d[sweep_fetch_req.buffer]   = 1'b0;
      failed_d[sweep_fetch_req.buffer]  = 1'b0;
    end
  end

  assign free_d  = ~loading_d & ~ready_d;
  assign error_d = !sweep_unit_stop && (error_q || error_now);

  // Ready is a flop, so it is only raised for a request already presented,
  // whose buffer field is then known to stay stable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q       <= '0;
      ready_q         <= '0;
      failed_q        <= '0;
      error_q         <= 1'b0;
      error_pulse_q   <= 1'b0;
      request_ready_q <= 1'b0;
      busy_q          <= 1'b0;
    end else begin
      loading_q <= loading_d;
      ready_q <= ready_d;
      failed_q <= failed_d;
      error_q <= error_d;
      error_pulse_q <= error_now && !error_q;
      request_ready_q <= sweep_fetch_req_valid && !request_fire && !error_d &&
          free_d[sweep_fetch_req.buffer];
      busy_q <= (outstanding_d != '0) || (loading_d != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Read address issue
  // ---------------------------------------------------------------------------
  // Bursts end on 128-byte lines, which never straddle a 4 KB boundary, so
  // every burst after the first of a load starts on a line.
  assign ar_fire = ar_valid_q && axi_arready;
  assign ar_line_room = BurstBits'(AxiBurstMax) -
      BurstBits'(load_addr_q[ar_buffer_q][LineBits-1:BeatByteBits]);
  assign ar_beats = (load_left_q[ar_buffer_q] < word_index_t'(ar_line_room)) ?
      BurstBits'(load_left_q[ar_buffer_q]) : ar_line_room;
  assign ar_load = (!ar_valid_q || ar_fire) && (load_left_q[ar_buffer_q] != '0) &&
      burst_push_ready && !error_q && !error_now &&
      !sweep_unit_stop;

  assign ar_next_left = load_left_q[ar_buffer_q] - word_index_t'(ar_beats);

  // Each buffer has its own line increment, which keeps the buffer choice off the carry chain.
  // The upper part of the line number is also held plus one, so the chain spans the low 20 bits.
  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_next_addr
    logic [LineLowBits:0] line_low_sum;

    assign line_low_sum = {1'b0, load_addr_q[buffer][LineHighLsb-1:LineBits]} + 1'b1;
    assign load_line_carry[buffer] = line_low_sum[LineLowBits];
    assign load_next_addr[buffer] = {
      load_line_carry[buffer] ? load_high_next_q[buffer]
                              : load_addr_q[buffer][AxiAddrBits-1:LineHighLsb],
      line_low_sum[LineLowBits-1:0],
      LineBits'(0)
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= '0;
      ar_len_q  <= '0;
    end else if (ar_load) begin
      ar_addr_q <= load_addr_q[ar_buffer_q];
      ar_len_q  <= AxiLenBits'(ar_beats - 1'b1);
    end
  end

  // Loads are issued in the order they were taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_buffer_q <= 1'b0;
    end else if ((load_left_q[ar_buffer_q] == '0) && (load_left_q[!ar_buffer_q] != '0)) begin
      ar_buffer_q <= !ar_buffer_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_addr_q <= '0;
      load_left_q <= '0;
    end else begin
      for (int buffer = 0; buffer < BufferCount; buffer++) begin
        if (ar_load && (ar_buffer_q == 1'(buffer))) begin
          load_addr_q[buffer] <= load_next_addr[buffer];
        end
      end
      if (ar_load) begin
        load_left_q[ar_buffer_q] <= ar_next_left;
      end
      if (sweep_unit_stop) begin
        load_left_q <= '0;
      end
      if (request_fire) begin
        load_addr_q[sweep_fetch_req.buffer] <= sweep_fetch_req.addr;
        load_left_q[sweep_fetch_req.buffer] <= {sweep_fetch_req.page_beats, 1'b0};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_high_next_q <= '0;
    end else begin
      for (int buffer = 0; buffer < BufferCount; buffer++) begin
        if (ar_load && (ar_buffer_q == 1'(buffer)) && load_line_carry[buffer]) begin
          load_high_next_q[buffer] <= load_high_next_q[buffer] + 1'b1;
        end
      end
      if (request_fire) begin
        load_high_next_q[sweep_fetch_req.buffer] <=
            sweep_fetch_req.addr[AxiAddrBits-1:LineHighLsb] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding and discarded bursts
  // ---------------------------------------------------------------------------
  // A burst is held in the order FIFO from the cycle its AR is presented
  // until its last beat is handled, so the FIFO also limits the bursts in
  // flight. On a stop every burst held then is discarded, the oldest first,
  // which is the order in which their beats return.
  assign burst_pop = r_valid_s1_q && r_last_s1_q && burst_pop_valid;
  assign outstanding_d = burst_count + OutstandingBits'(ar_load) - OutstandingBits'(burst_pop);

  always_comb begin
    discard_d = discard_q;
    if (burst_pop && r_discard) begin
      discard_d = discard_q - 1'b1;
    end
    if (sweep_unit_stop) begin
      discard_d = outstanding_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else begin
      discard_q <= discard_d;
    end
  end

  ryg_fifo #(
      .Width($bits(burst_t)),
      .Depth(OutstandingMax)
  ) u_burst_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(ar_load),
      .push_ready(burst_push_ready),
      .push_data ({ar_buffer_q, ar_next_left == '0}),
      .pop_valid (burst_pop_valid),
      .pop_ready (burst_pop),
      .pop_data  (burst_head),
      .count     (burst_count)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Ready follows the synchronized reset, which is itself a flop, so it is
  // high from the first cycle out of reset
  assign r_ready = rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1_q <= 1'b0;
    end else begin
      r_valid_s1_q <= axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_rvalid) begin
      r_data_s1_q  <= axi_rdata;
      r_error_s1_q <= (axi_rresp == RespSlvErr) || (axi_rresp == RespDecErr);
      r_last_s1_q  <= axi_rlast;
    end
  end

  assign r_discard   = discard_q != '0;
  assign r_store     = r_valid_s1_q && burst_pop_valid && !r_discard;
  assign r_load_done = r_store && r_last_s1_q && burst_head.last;
  assign error_now   = r_store && r_error_s1_q && !sweep_unit_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_word_q <= '0;
    end else begin
      if (r_store) begin
        write_word_q[burst_head.buffer] <= write_word_q[burst_head.buffer] + 1'b1;
      end
      if (request_fire) begin
        write_word_q[sweep_fetch_req.buffer] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer RAMs
  // ---------------------------------------------------------------------------
  // A write wins over a read of the same buffer. The delta engine only reads
  // a buffer whose map is complete, so the two never meet.
  assign ram_write_data = {LaneCount{r_data_s1_q}};

  for (genvar buffer = 0; buffer < BufferCount; buffer++) begin : g_buffer
    localparam logic BufferIndex = 1'(unsigned'(buffer));
    word_index_t write_word;

    assign write_word = write_word_q[buffer];
    assign ram_write[buffer] = r_store && (burst_head.buffer == BufferIndex);
    assign ram_read[buffer] = dlt_fetch_class_read_valid &&
        (dlt_fetch_class_read_buffer == BufferIndex);
    assign ram_addr[buffer] = ram_write[buffer] ? write_word[WordIndexBits-1:LaneBits]
                                                : dlt_fetch_class_read_addr;

    for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane
      assign ram_write_mask[buffer][lane*AxiDataBits+:AxiDataBits] =
          {AxiDataBits{write_word[LaneBits-1:0] == LaneBits'(unsigned'(lane))}};
    end

    ryg_ram_1p #(
        .Depth(BufferDepth),
        .Width(ClassWordBits)
    ) u_ram (
        .clk       (clk),
        .enable    (ram_write[buffer] || ram_read[buffer]),
        .write     (ram_write[buffer]),
        .addr      (ram_addr[buffer]),
        .write_data(ram_write_data),
        .write_mask(ram_write_mask[buffer]),
        .read_data (ram_read_data[buffer])
    );
  end

  // ---------------------------------------------------------------------------
  // Class read port
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1_q  <= 1'b0;
      read_buffer_s1_q <= 1'b0;
    end else begin
      read_valid_s1_q  <= dlt_fetch_class_read_valid;
      read_buffer_s1_q <= dlt_fetch_class_read_buffer;
    end
  end

  // Macro output registered behind the buffer select only
  always_ff @(posedge clk) begin
    if (read_valid_s1_q) begin
      class_data_q <= ram_read_data[read_buffer_s1_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fetch_sweep_req_ready     = request_ready_q;
  assign fetch_sweep_error         = error_pulse_q;
  assign fetch_dlt_map_ready       = ready_q;
  assign fetch_dlt_class_read_data = class_data_q;
  assign fetch_regs_busy           = busy_q;

  assign axi_arid                  = '0;
  assign axi_araddr                = ar_addr_q;
  assign axi_arlen                 = ar_len_q;
  assign axi_arsize                = ArSize;
  assign axi_arburst               = ArBurstIncr;
  assign axi_arcache               = ArCacheBufferable;
  assign axi_arprot                = '0;
  assign axi_arvalid               = ar_valid_q;
  assign axi_rready                = r_ready;

  // Reads use one ID, so the returned ID carries nothing
  // verilator lint_off UNUSEDSIGNAL
  logic unused_rid;
  assign unused_rid = ^axi_rid;
  // verilator lint_on UNUSEDSIGNAL

endmodule
