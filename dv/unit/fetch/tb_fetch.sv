// =============================================================================
// tb_fetch.sv
// Unit testbench of the reference map fetch
// =============================================================================

module tb_fetch;
  import ryg_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int unsigned Seed = 32'h0F37_C411;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned BufferCount = 2;
  localparam int unsigned LaneCount = ClassWordBits / AxiDataBits;
  localparam int unsigned BeatBytes = AxiDataBits / 8;
  localparam int unsigned BoundaryBytes = 4096;
  localparam int unsigned BurstsMax = 4;
  localparam int unsigned ReadyLag = 4;
  localparam int unsigned ErrorLag = 4;
  localparam int unsigned RequestWaitMax = 8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WatchdogCycles)) begin
      $fatal(1, "tb_fetch: watchdog expired at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                           sweep_unit_stop = 1'b0;
  logic                           sweep_fetch_req_valid = 1'b0;
  logic                           fetch_sweep_req_ready;
  fetch_req_t                     sweep_fetch_req = '0;
  logic                           fetch_sweep_error;
  logic       [              1:0] fetch_dlt_map_ready;
  logic                           dlt_fetch_class_read_valid = 1'b0;
  logic                           dlt_fetch_class_read_buffer = 1'b0;
  logic       [PairIndexBits-1:0] dlt_fetch_class_read_addr = '0;
  logic       [ClassWordBits-1:0] fetch_dlt_class_read_data;
  logic                           dlt_fetch_map_release = 1'b0;
  logic                           dlt_fetch_map_release_buffer = 1'b0;
  logic       [    AxiIdBits-1:0] axi_arid;
  logic       [  AxiAddrBits-1:0] axi_araddr;
  logic       [   AxiLenBits-1:0] axi_arlen;
  logic       [              2:0] axi_arsize;
  logic       [              1:0] axi_arburst;
  logic       [              3:0] axi_arcache;
  logic       [              2:0] axi_arprot;
  logic                           axi_arvalid;
  logic                           axi_arready = 1'b0;
  logic       [    AxiIdBits-1:0] axi_rid = '0;
  logic       [  AxiDataBits-1:0] axi_rdata = '0;
  logic       [              1:0] axi_rresp = '0;
  logic                           axi_rlast = 1'b0;
  logic                           axi_rvalid = 1'b0;
  logic                           axi_rready;
  logic                           fetch_regs_busy;

  ryg_ref_fetch u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sweep_unit_stop             (sweep_unit_stop),
      .sweep_fetch_req_valid       (sweep_fetch_req_valid),
      .fetch_sweep_req_ready       (fetch_sweep_req_ready),
      .sweep_fetch_req             (sweep_fetch_req),
      .fetch_sweep_error           (fetch_sweep_error),
      .fetch_dlt_map_ready         (fetch_dlt_map_ready),
      .dlt_fetch_class_read_valid  (dlt_fetch_class_read_valid),
      .dlt_fetch_class_read_buffer (dlt_fetch_class_read_buffer),
      .dlt_fetch_class_read_addr   (dlt_fetch_class_read_addr),
      .fetch_dlt_class_read_data   (fetch_dlt_class_read_data),
      .dlt_fetch_map_release       (dlt_fetch_map_release),
      .dlt_fetch_map_release_buffer(dlt_fetch_map_release_buffer),
      .axi_arid                    (axi_arid),
      .axi_araddr                  (axi_araddr),
      .axi_arlen                   (axi_arlen),
      .axi_arsize                  (axi_arsize),
      .axi_arburst                 (axi_arburst),
      .axi_arcache                 (axi_arcache),
      .axi_arprot                  (axi_arprot),
      .axi_arvalid                 (axi_arvalid),
      .axi_arready                 (axi_arready),
      .axi_rid                     (axi_rid),
      .axi_rdata                   (axi_rdata),
      .axi_rresp                   (axi_rresp),
      .axi_rlast                   (axi_rlast),
      .axi_rvalid                  (axi_rvalid),
      .axi_rready                  (axi_rready),
      .fetch_regs_busy             (fetch_regs_busy)
  );

  // ---------------------------------------------------------------------------
  // Host memory and failure reporting
  // ---------------------------------------------------------------------------
  logic [AxiAddrBits-1:0] error_low = '0;
  logic [AxiAddrBits-1:0] error_high = '0;

  function automatic logic [AxiDataBits-1:0] memory_word(logic [AxiAddrBits-1:0] addr);
    logic [63:0] mixed = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return mixed ^ {16'hC1A5, addr};
  endfunction

  function automatic logic in_error_range(logic [AxiAddrBits-1:0] addr);
    return (addr >= error_low) && (addr < error_high);
  endfunction

  function automatic void fail(string message);
    $display("tb_fetch: cycle %0d: %s", cycle, message);
    $fatal(1, "tb_fetch: mismatch");
  endfunction

  // ---------------------------------------------------------------------------
  // Load model
  // ---------------------------------------------------------------------------
  typedef enum {
    BufferFree,
    BufferLoading,
    BufferLoaded,
    BufferFailed
  } buffer_state_e;

  typedef struct {
    int                     buffer;
    logic [AxiAddrBits-1:0] addr;
    int                     words;
    int                     delivered;
    logic                   failed;
    longint                 cancelled;
    bit                     requested[];
  } load_t;

  load_t         loads             [          $];
  int            buffer_load       [BufferCount];
  buffer_state_e buffer_state      [BufferCount];
  longint        buffer_done       [BufferCount];
  longint        buffer_settle     [BufferCount];
  longint        error_seen = -1;
  longint        error_cleared = 0;
  int            error_pulses = 0;

  function automatic void model_reset();
    loads.delete();
    for (int buffer = 0; buffer < BufferCount; buffer++) begin
      buffer_load[buffer]   = -1;
      buffer_state[buffer]  = BufferFree;
      buffer_done[buffer]   = 0;
      buffer_settle[buffer] = cycle + 2;
    end
    error_seen   = -1;
    error_pulses = 0;
  endfunction

  function automatic void model_stop();
    foreach (loads[index]) begin
      if (loads[index].cancelled < 0) begin
        loads[index].cancelled = cycle;
      end
    end
    for (int buffer = 0; buffer < BufferCount; buffer++) begin
      buffer_load[buffer]   = -1;
      buffer_state[buffer]  = BufferFree;
      buffer_settle[buffer] = cycle + 2;
    end
    error_seen    = -1;
    error_cleared = cycle;
    error_pulses  = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI read slave
  // ---------------------------------------------------------------------------
  typedef struct {
    int                     load;
    logic [AxiAddrBits-1:0] addr;
    int                     beats;
    int                     sent;
    longint                 start;
  } burst_t;

  burst_t bursts                 [$];
  int     ar_ready_percent = 70;
  int     r_valid_percent = 70;
  int     r_latency_max = 6;
  longint ar_rise = 0;
  logic   ar_valid_before = 1'b0;
  int     ar_count = 0;
  logic   r_taken = 1'b0;

  function automatic void accept_ar();
    burst_t                   burst;
    logic   [AxiAddrBits-1:0] last_byte;
    int                       owner = -1;
    burst.addr  = axi_araddr;
    burst.beats = int'(axi_arlen) + 1;
    burst.sent  = 0;
    burst.start = cycle + longint'($urandom_range(1, r_latency_max));
    last_byte   = axi_araddr + AxiAddrBits'(burst.beats * int'(BeatBytes)) - 1'b1;

    if ((axi_arid != '0) || (axi_arsize != 3'd3) || (axi_arburst != 2'b01) ||
        (axi_arcache != 4'b0011) || (axi_arprot != '0)) begin
      fail("AR attribute fields");
    end
    if (burst.beats > int'(AxiBurstMax)) begin
      fail($sformatf("AR of %0d beats", burst.beats));
    end
    if (axi_araddr[2:0] != '0) begin
      fail($sformatf("AR address %h not aligned", axi_araddr));
    end
    if (axi_araddr[AxiAddrBits-1:12] != last_byte[AxiAddrBits-1:12]) begin
      fail($sformatf("AR %h of %0d beats crosses 4 KB", axi_araddr, burst.beats));
    end
    if (bursts.size() >= int'(BurstsMax)) begin
      fail("more than four read bursts outstanding");
    end

    // The newest load that holds the whole burst owns it
    for (int index = loads.size() - 1; index >= 0; index--) begin
      logic [AxiAddrBits-1:0] load_end;
      load_end = loads[index].addr + AxiAddrBits'(loads[index].words * int'(BeatBytes));
      if ((axi_araddr >= loads[index].addr) && (last_byte < load_end)) begin
        owner = index;
        break;
      end
    end
    if (owner < 0) begin
      fail($sformatf("AR %h outside every load", axi_araddr));
    end
    if ((loads[owner].cancelled >= 0) && (ar_rise > loads[owner].cancelled)) begin
      fail("AR raised after the stop");
    end
    if ((error_seen >= 0) && (ar_rise > error_seen + 1)) begin
      fail("AR raised after an error response");
    end
    for (int beat = 0; beat < burst.beats; beat++) begin
      int word = int'((axi_araddr - loads[owner].addr) >> 3) + beat;
      if (loads[owner].requested[word]) begin
        fail($sformatf("word %0d of a load requested twice", word));
      end
      loads[owner].requested[word] = 1'b1;
    end
    burst.load = owner;
    bursts.push_back(burst);
    ar_count++;
  endfunction

  // Beat delivered at the coming rising edge
  function automatic void deliver_beat(logic error);
    int owner = bursts[0].load;
    if (loads[owner].cancelled >= 0) begin
      return;
    end
    loads[owner].delivered++;
    if (error) begin
      loads[owner].failed = 1'b1;
      if (error_seen < 0) begin
        error_seen = cycle;
      end
    end
    if ((loads[owner].delivered == loads[owner].words) &&
        (buffer_load[loads[owner].buffer] == owner)) begin
      buffer_state[loads[owner].buffer] = loads[owner].failed ? BufferFailed : BufferLoaded;
      buffer_done[loads[owner].buffer]  = cycle;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      axi_arready     = 1'b0;
      axi_rvalid      = 1'b0;
      r_taken         = 1'b0;
      ar_valid_before = 1'b0;
    end else begin
      // Read address
      if (axi_arvalid && !ar_valid_before) begin
        ar_rise = cycle;
      end
      ar_valid_before = axi_arvalid;
      axi_arready = $urandom_range(0, 99) < ar_ready_percent;
      if (axi_arvalid && axi_arready) begin
        accept_ar();
        ar_valid_before = 1'b0;
      end

      // Read data, the beat taken at the last rising edge is retired first
      if (axi_rvalid && r_taken) begin
        bursts[0].sent++;
        if (bursts[0].sent == bursts[0].beats) begin
          void'(bursts.pop_front());
        end
        axi_rvalid = 1'b0;
      end
      if (!axi_rvalid && (bursts.size() != 0) && (cycle >= bursts[0].start) && ($urandom_range(
              0, 99
          ) < r_valid_percent)) begin
        logic [AxiAddrBits-1:0] addr;
        addr = bursts[0].addr + AxiAddrBits'(bursts[0].sent * int'(BeatBytes));
        axi_rvalid = 1'b1;
        axi_rdata = memory_word(addr);
        axi_rresp = in_error_range(addr) ?
            (addr[3] ? RespDecErr : RespSlvErr) : (addr[4] ? RespExOkay : RespOkay);
        axi_rlast = bursts[0].sent == bursts[0].beats - 1;
        axi_rid = 4'($urandom());
      end
      r_taken = axi_rvalid && axi_rready;
      if (r_taken) begin
        deliver_beat(axi_rresp[1]);
      end else if (axi_rvalid) begin
        fail("rready low with a beat presented");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n) begin
      for (int buffer = 0; buffer < BufferCount; buffer++) begin
        if (cycle >= buffer_settle[buffer]) begin
          if (fetch_dlt_map_ready[buffer] && (buffer_state[buffer] != BufferLoaded)) begin
            fail($sformatf("buffer %0d ready in model state %s", buffer, buffer_state[buffer].name()
                 ));
          end
          if (!fetch_dlt_map_ready[buffer] && (buffer_state[buffer] == BufferLoaded) &&
              (cycle > buffer_done[buffer] + longint'(ReadyLag))) begin
            fail($sformatf("buffer %0d not ready after its last beat", buffer));
          end
        end
      end
      if ((bursts.size() != 0) && !fetch_regs_busy) begin
        fail("busy low with bursts outstanding");
      end
      if (fetch_sweep_error) begin
        error_pulses++;
        if ((error_seen < 0) || (error_pulses > 1)) begin
          fail("unexpected error pulse");
        end
      end
      if ((error_seen >= 0) && (error_pulses == 0) &&
          (cycle > error_seen + longint'(ErrorLag))) begin
        fail("no error pulse after an error response");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests, releases and stops
  // ---------------------------------------------------------------------------
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic request(int buffer, logic [AxiAddrBits-1:0] addr, int page_beats);
    load_t load;
    int    waited = 0;
    sweep_fetch_req_valid      = 1'b1;
    sweep_fetch_req.buffer     = 1'(buffer);
    sweep_fetch_req.addr       = addr;
    sweep_fetch_req.page_beats = BeatIndexBits'(page_beats);
    while (!fetch_sweep_req_ready) begin
      @(negedge clk);
      waited = (buffer_state[buffer] == BufferFree) ? waited + 1 : 0;
      if ((error_seen < 0) && (waited > int'(RequestWaitMax))) begin
        fail($sformatf("request for free buffer %0d not taken", buffer));
      end
    end
    if (buffer_state[buffer] != BufferFree) begin
      fail($sformatf("request taken for buffer %0d in state %s", buffer, buffer_state[buffer].name()
           ));
    end
    load.buffer    = buffer;
    load.addr      = addr;
    load.words     = 2 * page_beats;
    load.delivered = 0;
    load.failed    = 1'b0;
    load.cancelled = -1;
    load.requested = new[load.words];
    loads.push_back(load);
    buffer_load[buffer]   = loads.size() - 1;
    buffer_state[buffer]  = BufferLoading;
    buffer_settle[buffer] = cycle + 2;
    @(negedge clk);
    sweep_fetch_req_valid = 1'b0;
  endtask

  task automatic release_buffer(int buffer);
    dlt_fetch_map_release        = 1'b1;
    dlt_fetch_map_release_buffer = 1'(buffer);
    if (buffer_state[buffer] == BufferLoaded) begin
      buffer_state[buffer] = BufferFree;
    end
    buffer_settle[buffer] = cycle + 2;
    @(negedge clk);
    dlt_fetch_map_release = 1'b0;
  endtask

  task automatic stop();
    sweep_unit_stop = 1'b1;
    model_stop();
    @(negedge clk);
    sweep_unit_stop = 1'b0;
  endtask

  task automatic wait_loaded(int buffer);
    while (buffer_state[buffer] == BufferLoading) begin
      @(negedge clk);
    end
    cycles(ReadyLag + 1);
  endtask

  task automatic wait_idle();
    int waited = 0;
    while ((bursts.size() != 0) || fetch_regs_busy) begin
      @(negedge clk);
      waited++;
      if ((bursts.size() == 0) && (waited > 8)) begin
        fail("busy after every burst returned");
      end
      if (waited > 100_000) begin
        fail("bursts never drained");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Class read port
  // ---------------------------------------------------------------------------
  typedef struct {
    longint                   due;
    logic [ClassWordBits-1:0] data;
    logic [ClassWordBits-1:0] mask;
  } read_expect_t;

  read_expect_t read_expected[$];

  always @(negedge clk) begin
    if (rst_n && (read_expected.size() != 0) && (read_expected[0].due == cycle)) begin
      if ((fetch_dlt_class_read_data & read_expected[0].mask) !=
          (read_expected[0].data & read_expected[0].mask)) begin
        fail($sformatf(
             "class read data %h, expected %h", fetch_dlt_class_read_data, read_expected[0].data));
      end
      void'(read_expected.pop_front());
    end
  end

  function automatic void expect_pair(int buffer, int pair);
    read_expect_t expected;
    load_t        load = loads[buffer_load[buffer]];
    expected.due  = cycle + 2;
    expected.data = '0;
    expected.mask = '0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      int word = int'(LaneCount) * pair + lane;
      if (word < load.words) begin
        expected.data[lane*AxiDataBits+:AxiDataBits] =
            memory_word(load.addr + AxiAddrBits'(word * int'(BeatBytes)));
        expected.mask[lane*AxiDataBits+:AxiDataBits] = '1;
      end
    end
    read_expected.push_back(expected);
  endfunction

  // Reads every pair of the loaded buffers, one read per cycle, in random
  // buffer order so that consecutive data differ
  task automatic read_maps(int buffer_mask);
    int pairs[BufferCount];
    int next [BufferCount];
    for (int buffer = 0; buffer < BufferCount; buffer++) begin
      pairs[buffer] = 0;
      next[buffer]  = 0;
      if (buffer_mask[buffer]) begin
        if (!fetch_dlt_map_ready[buffer]) begin
          fail($sformatf("buffer %0d not ready for reading", buffer));
        end
        pairs[buffer] = (loads[buffer_load[buffer]].words + int'(LaneCount) - 1) / LaneCount;
      end
    end
    while ((next[0] < pairs[0]) || (next[1] < pairs[1])) begin
      int buffer = $urandom_range(0, 1);
      if (next[buffer] >= pairs[buffer]) begin
        buffer = 1 - buffer;
      end
      dlt_fetch_class_read_valid  = 1'b1;
      dlt_fetch_class_read_buffer = 1'(buffer);
      dlt_fetch_class_read_addr   = PairIndexBits'(next[buffer]);
      expect_pair(buffer, next[buffer]);
      next[buffer]++;
      @(negedge clk);
    end
    dlt_fetch_class_read_valid = 1'b0;
    cycles(3);
    if (read_expected.size() != 0) begin
      fail("class reads left unchecked");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic logic [AxiAddrBits-1:0] random_addr();
    return {AxiAddrBits'($urandom()) << 12} | AxiAddrBits'({$urandom_range(0, 511), 3'b000});
  endfunction

  task automatic phase_reset();
    rst_n = 1'b0;
    model_reset();
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic phase_lengths();
    int sizes[$] = '{1, 3, 7, 8, 9, 17, 63, 255, 1025, 2559, 2560};
    int buffer = 0;
    foreach (sizes[index]) begin
      logic [AxiAddrBits-1:0] addr = random_addr();
      // Start a few beats below a 4 KB boundary every other time
      if (index % 2 == 1) begin
        addr = {addr[AxiAddrBits-1:12], 12'(BoundaryBytes - 8 * $urandom_range(1, 20))};
      end
      request(buffer, addr, sizes[index]);
      wait_loaded(buffer);
      read_maps(1 << buffer);
      release_buffer(buffer);
      buffer = 1 - buffer;
    end

    // A whole map that crosses a 128 MB boundary carries into the upper address
    begin
      logic [AxiAddrBits-1:0] addr = random_addr();
      addr = {addr[AxiAddrBits-1:27], 15'h7fff, 12'(BoundaryBytes - 8 * $urandom_range(1, 20))};
      request(buffer, addr, 2560);
      wait_loaded(buffer);
      read_maps(1 << buffer);
      release_buffer(buffer);
    end
    wait_idle();
  endtask

  task automatic phase_both_buffers();
    ar_ready_percent = 40;
    r_valid_percent  = 50;
    r_latency_max    = 20;
    request(0, random_addr(), 301);
    request(1, random_addr(), 77);
    // A request for a buffer that is not free waits until its release
    fork
      request(0, random_addr(), 5);
      begin
        wait_loaded(0);
        wait_loaded(1);
        read_maps(3);
        cycles(20);
        release_buffer(0);
      end
    join
    wait_loaded(0);
    read_maps(3);
    release_buffer(0);
    release_buffer(1);
    wait_idle();
    ar_ready_percent = 70;
    r_valid_percent  = 70;
    r_latency_max    = 6;
  endtask

  task automatic phase_error();
    logic [AxiAddrBits-1:0] addr = random_addr();
    // A loaded buffer stays ready through the other buffer's error
    request(1, random_addr(), 40);
    wait_loaded(1);
    error_low = addr + 48'd640;
    error_high = addr + 48'd648;
    r_latency_max = 30;
    request(0, addr, 500);
    while (error_seen < 0) begin
      @(negedge clk);
    end
    wait_idle_bursts();
    cycles(20);
    if (fetch_dlt_map_ready[0] || !fetch_dlt_map_ready[1] || !fetch_regs_busy) begin
      fail("buffer states after an error response");
    end
    if (error_pulses != 1) begin
      fail($sformatf("%0d error pulses", error_pulses));
    end
    stop();
    wait_idle();
    error_low     = '0;
    error_high    = '0;
    r_latency_max = 6;

    // Error on the last beat of a load
    addr          = random_addr();
    error_low     = addr + 48'd8 * 63;
    error_high    = addr + 48'd8 * 64;
    request(1, addr, 32);
    while (error_seen < 0) begin
      @(negedge clk);
    end
    wait_idle_bursts();
    cycles(10);
    if (fetch_dlt_map_ready[1]) begin
      fail("buffer ready after an error on its last beat");
    end
    stop();
    wait_idle();

    // Error in the middle of a load on a fast slave, where new bursts could
    // still be issued in the cycle the error is seen
    ar_ready_percent = 100;
    r_valid_percent  = 100;
    r_latency_max    = 1;
    for (int trial = 0; trial < 16; trial++) begin
      ar_ready_percent = (trial % 4 < 2) ? 100 : 30;
      addr             = random_addr();
      error_low        = addr + 48'd8 * 48'($urandom_range(0, 40));
      error_high       = error_low + 48'd8;
      request(trial % 2, addr, 256);
      while (error_seen < 0) begin
        @(negedge clk);
      end
      wait_idle_bursts();
      cycles(4);
      stop();
      wait_idle();
    end
    ar_ready_percent = 70;
    r_valid_percent  = 70;
    r_latency_max    = 6;
    error_low        = '0;
    error_high       = '0;
  endtask

  task automatic wait_idle_bursts();
    while (bursts.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic phase_stop();
    int loaded;
    // Stop with bursts of both buffers in flight on a slow slave, the second
    // load being the one whose bursts remain
    r_latency_max   = 40;
    r_valid_percent = 30;
    request(0, random_addr(), 12);
    request(1, random_addr(), 600);
    cycles(120);
    stop();
    if (fetch_dlt_map_ready != '0) begin
      fail("buffer ready after a stop");
    end

    // New loads of both buffers while the stopped bursts still drain
    r_latency_max   = 6;
    r_valid_percent = 70;
    request(1, random_addr(), 130);
    request(0, random_addr(), 9);
    wait_loaded(1);
    wait_loaded(0);
    read_maps(3);
    release_buffer(1);
    release_buffer(0);
    wait_idle();

    // Stop right after a request, with nothing issued yet
    request(0, random_addr(), 20);
    stop();
    wait_idle();
    loaded = ar_count;
    cycles(20);
    if (ar_count != loaded) begin
      fail("AR issued after a stop");
    end
    request(0, random_addr(), 21);
    wait_loaded(0);
    read_maps(1);
    release_buffer(0);
    wait_idle();
  endtask

  task automatic phase_reset_in_traffic();
    r_latency_max = 10;
    request(0, random_addr(), 900);
    cycles(200);
    rst_n = 1'b0;
    model_reset();
    cycles(2);
    if (axi_arvalid || axi_rready || fetch_regs_busy || (fetch_dlt_map_ready != '0) ||
        fetch_sweep_req_ready) begin
      fail("outputs active in reset");
    end
    rst_n = 1'b1;
    // A request presented in the first cycle after reset
    request(1, random_addr(), 11);
    wait_loaded(1);
    read_maps(2);
    release_buffer(1);
    wait_idle();
    r_latency_max = 6;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    process::self().srandom(Seed);
    phase_reset();
    phase_lengths();
    phase_both_buffers();
    phase_error();
    phase_stop();
    phase_reset_in_traffic();
    cycles(10);
    $display("PASS fetch");
    $finish;
  end

endmodule
