// =============================================================================
// ryg_cover_regs_chk.sv
// Cover points of the register file
// =============================================================================

module ryg_cover_regs_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the signals they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pwrite,
    input logic [ApbAddrBits-1:0] apb_paddr,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic [            3:0] queue_regs_desc_count,
    input logic                   start,
    input logic                   push_refused,
    input logic                   clear_counters,
    input logic [            4:0] counter_event,
    input logic [            4:0] irq_event,
    input logic [            4:0] irq_clear
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [ApbAddrBits-1:0] TableFirst = 16'h0400;
  localparam logic [ApbAddrBits-1:0] TableEnd = 16'h1000;

  logic apb_done;

  assign apb_done = apb_psel && apb_penable && apb_pready;

  c_push_refused_queue :
  cover property (@(posedge clk) start && push_refused &&
    (queue_regs_desc_count == 4'(DescFifoDepth)));
  c_push_refused_slots :
  cover property (@(posedge clk) start && push_refused &&
    (queue_regs_desc_count < 4'(DescFifoDepth)));
  c_table_write_refused :
  cover property (@(posedge clk) apb_done && apb_pwrite && apb_pslverr &&
    (apb_paddr >= TableFirst) && (apb_paddr < TableEnd));
  c_irq_clear_meets_event :
  cover property (@(posedge clk) (irq_event & irq_clear) != '0);
  c_clear_meets_count :
  cover property (@(posedge clk) clear_counters && (counter_event != '0));
  c_apb_in_reset :
  cover property (@(posedge clk) apb_psel && !rst_n);
  c_apb_first_cycle :
  cover property (@(posedge clk) apb_psel && !apb_penable && rst_n && $past(!rst_n));

endmodule

bind ryg_apb_regs ryg_cover_regs_chk u_cover_chk (.*);
