// =============================================================================
// ryg_sweep_page_track.sv
// Completed reads and pages, page records
// =============================================================================

module ryg_sweep_page_track
  import ryg_pkg::*;
#(
    parameter int unsigned PageBlockBits = 20
) (
    input logic clk,
    input logic rst_n,

    input logic job_load,

    // Job constants
    input logic                       bisect_job,
    input logic                       window,
    input logic [        RowBits-1:0] row,
    input logic [        RowBits-1:0] row_stride,
    input logic [RepeatIndexBits-1:0] last_repeat,
    input logic [      LevelBits-1:0] last_level,
    input logic [  ReadIndexBits-1:0] slots_repeat,
    input logic [    AxiAddrBits-1:0] page_base,
    input logic [  PageBlockBits-1:0] page_block_bytes,

    // Completed reads
    input  logic read_done,
    output logic done_first_of_level,
    output logic done_last_of_level,

    // Bisect stepper
    input logic                        bisect_page_end,
    input logic                        bisect_found,
    input logic signed [LevelBits-1:0] bisect_level,

    // Results
    output logic                             page_done,
    output logic                             record_valid,
    output page_record_t                     record,
    output logic         [PageCountBits-1:0] pages_done,
    output logic         [             31:0] reads_done,
    output logic                             job_bisect_found,
    output logic signed  [    LevelBits-1:0] job_bisect_level
);

  localparam logic [AxiAddrBits-1:0] WindowBlockBytes = AxiAddrBits'(WindowDumpBytes);
  localparam logic signed [LevelBits-1:0] NoLevel = '0;

  // ---------------------------------------------------------------------------
  // Position of the next read to complete
  // ---------------------------------------------------------------------------
  logic [        RepeatIndexBits-1:0] repeat_q;
  logic [              LevelBits-1:0] level_q;
  logic [          ReadIndexBits-1:0] read_q;
  logic [          PageCountBits-1:0] page_q;
  logic [                RowBits-1:0] row_q;
  logic [            AxiAddrBits-1:0] addr_q;
  logic [AxiAddrBits-1:PageBlockBits] addr_upper_next_q;
  logic [            PageBlockBits:0] addr_lower_sum;
  logic [            AxiAddrBits-1:0] addr_next;
  logic [          PageCountBits-1:0] pages_done_q;
  logic [                       31:0] reads_done_q;
  logic                               page_complete;

  // Next page block, with the upper bits incremented ahead of the carry
  assign addr_lower_sum = {1'b0, addr_q[PageBlockBits-1:0]} + {1'b0, page_block_bytes};
  assign addr_next = {
    addr_lower_sum[PageBlockBits] ? addr_upper_next_q : addr_q[AxiAddrBits-1:PageBlockBits],
    addr_lower_sum[PageBlockBits-1:0]
  };

  assign done_first_of_level = (repeat_q == '0);
  assign done_last_of_level = (repeat_q == last_repeat);
  assign page_complete = bisect_job ? bisect_page_end :
                         (read_done && done_last_of_level && (level_q == last_level));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repeat_q          <= '0;
      level_q           <= '0;
      read_q            <= '0;
      page_q            <= '0;
      row_q             <= '0;
      addr_q            <= '0;
      addr_upper_next_q <= '0;
      pages_done_q      <= '0;
      reads_done_q      <= '0;
    end else if (job_load) begin
      repeat_q          <= '0;
      level_q           <= '0;
      read_q            <= '0;
      page_q            <= '0;
      row_q             <= row;
      addr_q            <= page_base;
      addr_upper_next_q <= page_base[AxiAddrBits-1:PageBlockBits] + 1'b1;
      pages_done_q      <= '0;
      reads_done_q      <= '0;
    end else begin
      if (read_done) begin
        reads_done_q <= reads_done_q + 1'b1;
        read_q       <= read_q + 1'b1;
        repeat_q     <= done_last_of_level ? '0 : repeat_q + 1'b1;
        if (done_last_of_level && !bisect_job) begin
          level_q <= (level_q == last_level) ? '0 : level_q + 1'b1;
        end
      end
      if (page_complete) begin
        read_q <= '0;
        page_q <= page_q + 1'b1;
        row_q  <= row_q + row_stride;
        addr_q <= addr_next;
        if (addr_lower_sum[PageBlockBits]) begin
          addr_upper_next_q <= addr_upper_next_q + 1'b1;
        end
        pages_done_q <= pages_done_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Page record and result of the last page
  // ---------------------------------------------------------------------------
  logic                         page_done_q;
  logic                         record_valid_q;
  page_record_t                 record_q;
  logic                         job_found_q;
  logic signed  [LevelBits-1:0] job_level_q;
  logic                         found_now;
  logic signed  [LevelBits-1:0] level_now;

  assign found_now = bisect_job && bisect_found;
  assign level_now = found_now ? bisect_level : NoLevel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_done_q    <= 1'b0;
      record_valid_q <= 1'b0;
      job_found_q    <= 1'b0;
      job_level_q    <= '0;
    end else if (job_load) begin
      page_done_q    <= 1'b0;
      record_valid_q <= 1'b0;
      job_found_q    <= 1'b0;
      job_level_q    <= '0;
    end else begin
      page_done_q    <= page_complete;
      record_valid_q <= page_complete;
      if (page_complete) begin
        job_found_q <= found_now;
        job_level_q <= level_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (page_complete) begin
      record_q.page_addr    <= addr_q + (window ? WindowBlockBytes : '0);
      record_q.page_index   <= page_q;
      record_q.row          <= row_q;
      record_q.reads        <= bisect_job ? read_q : slots_repeat;
      record_q.bisect_found <= found_now;
      record_q.bisect_level <= level_now;
    end
  end

  assign page_done        = page_done_q;
  assign record_valid     = record_valid_q;
  assign record           = record_q;
  assign pages_done       = pages_done_q;
  assign reads_done       = reads_done_q;
  assign job_bisect_found = job_found_q;
  assign job_bisect_level = job_level_q;

endmodule
