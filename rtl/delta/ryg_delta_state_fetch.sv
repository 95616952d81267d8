// =============================================================================
// ryg_delta_state_fetch.sv
// Page-state RAM with word prefetch and write-back queue
// =============================================================================

module ryg_delta_state_fetch
  import ryg_pkg::*;
  import ryg_delta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Bursts
    input slot_t [SlotCount-1:0] slots,
    input logic  [  TagBits-1:0] next_tag,

    // Prefetched words, oldest first
    output logic         head_valid,
    output state_entry_t head,
    input  logic         pop,

    // Write-back of a finished pair
    input logic                     write_valid,
    input logic [PairIndexBits-1:0] write_pair,
    input logic [StateWordBits-1:0] write_word,

    // Status
    output logic write_idle,
    output logic fifo_overflow
);

  localparam int unsigned PtrBits = $clog2(StateFifoDepth);
  localparam int unsigned CountBits = $clog2(StateFifoDepth + 1);
  localparam int unsigned QueuePtrBits = $clog2(WriteQueueDepth);
  localparam int unsigned QueueCountBits = $clog2(WriteQueueDepth + 1);

  typedef struct packed {
    logic [PairIndexBits-1:0] pair;
    logic [StateWordBits-1:0] word;
  } write_entry_t;

  function automatic logic [PtrBits-1:0] next_entry(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(StateFifoDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [QueuePtrBits-1:0] next_queue(logic [QueuePtrBits-1:0] ptr);
    return (ptr == QueuePtrBits'(WriteQueueDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Prefetch FIFO
  // ---------------------------------------------------------------------------
  state_entry_t                       entry_q       [ StateFifoDepth];
  logic         [ StateFifoDepth-1:0] entry_valid_q;
  logic         [        PtrBits-1:0] entry_write_q;
  logic         [        PtrBits-1:0] entry_read_q;
  logic         [      CountBits-1:0] entry_count_q;

  // ---------------------------------------------------------------------------
  // Write-back queue
  // ---------------------------------------------------------------------------
  write_entry_t                       queue_q       [WriteQueueDepth];
  logic         [WriteQueueDepth-1:0] queue_valid_q;
  logic         [   QueuePtrBits-1:0] queue_write_q;
  logic         [   QueuePtrBits-1:0] queue_read_q;
  logic         [ QueueCountBits-1:0] queue_count_q;

  // ---------------------------------------------------------------------------
  // Read pointer and read in flight
  // ---------------------------------------------------------------------------
  logic         [        TagBits-1:0] read_tag_q;
  logic         [  PairIndexBits-1:0] read_pair_q;
  logic                               flight_q;
  logic         [        TagBits-1:0] flight_tag_q;
  logic         [  PairIndexBits-1:0] flight_pair_q;

  // verilator lint_off UNUSEDSIGNAL
  // The prefetch needs only the tag and the length of a burst
  slot_t                              read_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic                               known;
  logic         [    PairIndexBits:0] pair_limit;
  logic                               advance;
  logic                               hazard;
  logic                               room;
  logic                               do_write;
  logic                               do_read;
  logic                               push;
  logic         [  StateWordBits-1:0] ram_read_data;

  // Past the known bursts, only pair 0 of the next burst can be read ahead
  assign read_slot = slots[read_tag_q[0]];
  assign known = read_slot.valid && (read_slot.tag == read_tag_q);
  assign pair_limit = known ? (PairIndexBits + 1)'((read_slot.beats + 1'b1) >> 1) :
      (PairIndexBits + 1)'(1);
  assign advance = known && ({1'b0, read_pair_q} >= pair_limit);
  assign room = (32'(entry_count_q) + 32'(flight_q)) < StateFifoDepth;

  // A pair still waiting for its write-back must not be read again
  always_comb begin
    hazard = flight_q && (flight_pair_q == read_pair_q);
    for (int e = 0; e < StateFifoDepth; e++) begin
      if (entry_valid_q[e] && (entry_q[e].pair == read_pair_q)) begin
        hazard = 1'b1;
      end
    end
    for (int e = 0; e < WriteQueueDepth; e++) begin
      if (queue_valid_q[e] && (queue_q[e].pair == read_pair_q)) begin
        hazard = 1'b1;
      end
    end
  end

  // Write-backs take the port first
  assign do_write = (queue_count_q != '0);
  assign do_read = !do_write && !advance && ({1'b0, read_pair_q} < pair_limit) && room && !hazard;
  assign push = flight_q && !flush;

  ryg_ram_1p #(
      .Depth(PageStatePairs),
      .Width(StateWordBits)
  ) u_state_ram (
      .clk       (clk),
      .enable    (do_write || do_read),
      .write     (do_write),
      .addr      (do_write ? queue_q[queue_read_q].pair : read_pair_q),
      .write_data(queue_q[queue_read_q].word),
      .write_mask({StateWordBits{1'b1}}),
      .read_data (ram_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag_q    <= '0;
      read_pair_q   <= '0;
      flight_q      <= 1'b0;
      flight_tag_q  <= '0;
      flight_pair_q <= '0;
    end else if (flush) begin
      read_tag_q  <= next_tag;
      read_pair_q <= '0;
      flight_q    <= 1'b0;
    end else begin
      flight_q <= do_read;
      if (do_read) begin
        flight_tag_q  <= read_tag_q;
        flight_pair_q <= read_pair_q;
        read_pair_q   <= read_pair_q + 1'b1;
      end else if (advance) begin
        read_tag_q  <= read_tag_q + 1'b1;
        read_pair_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch FIFO control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_write_q <= '0;
      entry_read_q  <= '0;
      entry_count_q <= '0;
    end else if (flush) begin
      entry_valid_q <= '0;
      entry_write_q <= '0;
      entry_read_q  <= '0;
      entry_count_q <= '0;
    end else begin
      if (push) begin
        entry_valid_q[entry_write_q] <= 1'b1;
        entry_write_q                <= next_entry(entry_write_q);
      end
      if (pop) begin
        entry_valid_q[entry_read_q] <= 1'b0;
        entry_read_q                <= next_entry(entry_read_q);
      end
      entry_count_q <= entry_count_q + CountBits'(push) - CountBits'(pop);
    end
  end

  // RAM output goes straight into the FIFO entry
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[entry_write_q] <= '{tag: flight_tag_q, pair: flight_pair_q, word: ram_read_data};
    end
  end

  assign head_valid = (entry_count_q != '0);
  assign head       = entry_q[entry_read_q];

  // ---------------------------------------------------------------------------
  // Write-back queue control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (flush) begin
      queue_valid_q <= '0;
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (write_valid) begin
        queue_valid_q[queue_write_q] <= 1'b1;
        queue_write_q                <= next_queue(queue_write_q);
      end
      if (do_write) begin
        queue_valid_q[queue_read_q] <= 1'b0;
        queue_read_q                <= next_queue(queue_read_q);
      end
      queue_count_q <= queue_count_q + QueueCountBits'(write_valid) - QueueCountBits'(do_write);
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      queue_q[queue_write_q] <= '{pair: write_pair, word: write_word};
    end
  end

  assign write_idle = (queue_count_q == '0);
  assign fifo_overflow = (push && !pop && (entry_count_q == CountBits'(StateFifoDepth))) ||
      (write_valid && !do_write && (queue_count_q == QueueCountBits'(WriteQueueDepth)));

endmodule
