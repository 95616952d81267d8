// =============================================================================
// ryg_apb_regs_chk.sv
// Protocol and command checks of the register file
// =============================================================================

module ryg_apb_regs_chk
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   apb_psel,
    input logic                   apb_penable,
    input logic                   apb_pwrite,
    input logic [ApbAddrBits-1:0] apb_paddr,
    input logic [ApbDataBits-1:0] apb_pwdata,
    input logic [            3:0] apb_pstrb,
    input logic                   apb_pready,
    input logic                   apb_pslverr,
    input logic                   irq,

    input logic       regs_queue_push,
    input logic       regs_queue_pop,
    input logic       regs_queue_resume,
    input logic       regs_engine_abort,
    input logic       queue_regs_full,
    input logic [3:0] queue_regs_desc_count,
    input logic       queue_regs_job_active,

    input logic regs_seq_table_write_valid,
    input logic regs_seq_table_read_valid,
    input logic seq_regs_table_read_data_valid,

    input logic                           regs_hist_read_valid,
    input hist_host_addr_t                regs_hist_read_addr,
    input logic                           hist_regs_read_ready,
    input logic                           hist_regs_read_data_valid,
    input logic            [SetCount-1:0] regs_hist_release,

    input logic [4:0] irq_status_q,
    input logic [4:0] irq_mask_q
);

  // ---------------------------------------------------------------------------
  // Outstanding histogram read
  // ---------------------------------------------------------------------------
  logic hist_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_pending_q <= 1'b0;
    end else begin
      if (regs_hist_read_valid && hist_regs_read_ready) begin
        hist_pending_q <= 1'b1;
      end else if (hist_regs_read_data_valid) begin
        hist_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB slave
  // ---------------------------------------------------------------------------
  // Checked from the second cycle of a reset, because a reset that is already
  // low when simulation starts reaches the flops only on the first clock edge
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !apb_pready && !irq);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  // Master side of the handshake
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_pready |=> apb_psel && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ));

  a_write_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_pwrite && !apb_pready |=> $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ));

  // ---------------------------------------------------------------------------
  // Histogram readback
  // ---------------------------------------------------------------------------
  a_hist_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_hist_read_valid && !hist_regs_read_ready |=> regs_hist_read_valid && $stable(
      regs_hist_read_addr
  ));

  a_hist_single :
  assert property (@(posedge clk) disable iff (!rst_n) regs_hist_read_valid |-> !hist_pending_q);

  a_hist_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    hist_regs_read_data_valid |-> hist_pending_q);

  // ---------------------------------------------------------------------------
  // Command tables
  // ---------------------------------------------------------------------------
  a_table_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_table_read_valid |=> seq_regs_table_read_data_valid);

  a_table_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_table_read_data_valid |-> $past(
      regs_seq_table_read_valid
  ));

  a_table_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_table_write_valid |-> !queue_regs_job_active && (queue_regs_desc_count == '0));

  // ---------------------------------------------------------------------------
  // Commands, one per transfer
  // ---------------------------------------------------------------------------
  logic [7:0] command;

  assign command = {
    regs_queue_push,
    regs_queue_pop,
    regs_queue_resume,
    regs_engine_abort,
    regs_hist_release,
    regs_seq_table_write_valid,
    regs_seq_table_read_valid
  };

  a_command_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(command));

  a_command_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (command != '0) |=> (command == '0));

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) regs_queue_push |-> !queue_regs_full);

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_mask_q));

endmodule

bind ryg_apb_regs ryg_apb_regs_chk u_chk (.*);
