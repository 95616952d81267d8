// =============================================================================
// ryg_apb_regs_formal_sva.sv
// Concurrent assertions of the register file proof
// =============================================================================

module ryg_apb_regs_formal_sva
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB and requests
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic                regs_queue_push,
    input logic                regs_queue_pop,
    input logic                regs_queue_resume,
    input logic                regs_engine_abort,
    input logic [SetCount-1:0] regs_hist_release,
    input logic                regs_seq_restore_discard,
    input logic                regs_seq_table_write_valid,
    input logic                queue_regs_full,
    input logic                hist_regs_read_data_valid,
    input logic                seq_regs_table_read_data_valid,
    input logic                hist_outstanding_q,

    // Specification outcome and transfer tracking
    input logic       decode,
    input logic       decoded_q,
    input logic [1:0] kind_q,
    input logic [1:0] expect_kind,
    input logic       error_q,
    input logic [1:0] wait_q,
    input logic       hist_data_q,
    input logic [7:0] expect_command,
    input logic       push_refused_q,
    input logic       table_write_q,
    input logic       table_phase_ok,
    input logic       hist_phase_ok,
    input logic [6:0] reserved_slots,
    input logic       push_refused_rule,

    // Design state
    input logic [2:0] apb_state_q,
    input logic       pready_q,
    input logic       pslverr_q,
    input logic       table_read_valid_q,
    input logic       hist_read_valid_q,
    input logic       irq_overflow,
    input logic       job_active_q,
    input logic       halted_q,
    input logic       offer_q,
    input logic       full_q,
    input logic [4:0] flush_count_q,
    input logic [4:0] reserved_q,
    input logic [3:0] desc_fifo_count,
    input logic [4:0] id_fifo_count,
    input logic [4:0] cmpl_fifo_count,
    input logic [2:0] desc_read_ptr,
    input logic [2:0] desc_write_ptr,
    input logic [3:0] id_read_ptr,
    input logic [3:0] id_write_ptr,
    input logic [3:0] cmpl_read_ptr,
    input logic [3:0] cmpl_write_ptr
);

  localparam logic [1:0] KindPlain = 2'd0;
  localparam logic [1:0] KindTable = 2'd1;
  localparam logic [1:0] KindHist = 2'd2;

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateReply = 3'd1;

  // ---------------------------------------------------------------------------
  // PREADY
  // ---------------------------------------------------------------------------
  p_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

  p_ready_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pready |-> apb_psel && apb_penable && decoded_q);

  p_ready_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
    decode && (expect_kind == KindPlain) |=> apb_pready);

  p_ready_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    decode && (expect_kind == KindTable) |=> !apb_pready ##1 !apb_pready ##1 apb_pready);

  p_ready_hist :
  assert property (@(posedge clk) disable iff (!rst_n)
    decoded_q && (kind_q == KindHist) |-> apb_pready == hist_data_q);

  // ---------------------------------------------------------------------------
  // PSLVERR
  // ---------------------------------------------------------------------------
  p_error_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  p_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_pslverr == error_q);

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  p_command_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        regs_queue_push,
        regs_queue_pop,
        regs_queue_resume,
        regs_engine_abort,
        regs_hist_release,
        regs_seq_restore_discard
      }
  ));

  p_command :
  assert property (@(posedge clk) disable iff (!rst_n)
    decode |=> {regs_seq_restore_discard, regs_hist_release, regs_queue_resume, regs_queue_pop,
                regs_engine_abort, regs_queue_push}
               == {$past(
      expect_command[7:5]
  ), $past(
      expect_command[3:0]
  )});

  p_command_none :
  assert property (@(posedge clk) disable iff (!rst_n)
    !decode |=> !regs_queue_push && !regs_queue_pop && !regs_queue_resume && !regs_engine_abort
                && (regs_hist_release == '0) && !regs_seq_restore_discard);

  p_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) regs_queue_push |-> !queue_regs_full);

  p_overflow_irq :
  assert property (@(posedge clk) disable iff (!rst_n) push_refused_q |-> irq_overflow);

  p_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_seq_table_write_valid == table_write_q);

  // ---------------------------------------------------------------------------
  // Inductive lemmas, register file and transfer
  // ---------------------------------------------------------------------------
  l_state :
  assert property (@(posedge clk) disable iff (!rst_n) (apb_state_q == StateIdle) == !decoded_q);

  l_access :
  assert property (@(posedge clk) disable iff (!rst_n) decoded_q |-> apb_psel && apb_penable);

  l_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pready_q == (apb_state_q == StateReply));

  l_error :
  assert property (@(posedge clk) disable iff (!rst_n) decoded_q |-> pslverr_q == error_q);

  l_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
    decoded_q && (kind_q == KindPlain) |-> (apb_state_q == StateReply) && (wait_q == 2'd0));

  l_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    decoded_q && (kind_q == KindTable) |-> table_phase_ok);

  l_table_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decoded_q && (kind_q == KindTable)) |->
      !table_read_valid_q && !seq_regs_table_read_data_valid);

  l_hist :
  assert property (@(posedge clk) disable iff (!rst_n)
    decoded_q && (kind_q == KindHist) |-> hist_phase_ok);

  l_hist_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(decoded_q && (kind_q == KindHist)) |->
      !hist_read_valid_q && !hist_outstanding_q && !hist_data_q);

  l_kind :
  assert property (@(posedge clk) disable iff (!rst_n) kind_q != 2'd3);

  // ---------------------------------------------------------------------------
  // Inductive lemmas, job queue
  // ---------------------------------------------------------------------------
  l_desc_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    (desc_fifo_count <= 4'(DescFifoDepth))
    && (desc_write_ptr == desc_read_ptr + 3'(desc_fifo_count)));

  l_id_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    (id_fifo_count == flush_count_q + 5'(desc_fifo_count))
    && (id_write_ptr == id_read_ptr + 4'(id_fifo_count)));

  l_cmpl_fifo :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmpl_write_ptr == cmpl_read_ptr + 4'(cmpl_fifo_count));

  l_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (7'(reserved_q) == reserved_slots) && (reserved_slots <= 7'(CmplFifoDepth)));

  l_full :
  assert property (@(posedge clk) disable iff (!rst_n) full_q == push_refused_rule);

  l_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_q == ((desc_fifo_count != '0) && !job_active_q && !halted_q && (flush_count_q == '0)));

endmodule

bind ryg_apb_regs_formal ryg_apb_regs_formal_sva u_sva (.*);
