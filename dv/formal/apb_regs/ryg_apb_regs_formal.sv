// =============================================================================
// ryg_apb_regs_formal.sv
// Register file and job queue proof wrapper
// =============================================================================

module ryg_apb_regs_formal
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic master_rst_n,

    // Free stimulus, APB master
    input logic                   start_request,
    input logic                   write,
    input logic [ApbAddrBits-1:0] addr,
    input logic [ApbDataBits-1:0] wdata,
    input logic [            3:0] strb,

    // Free stimulus, other units
    input logic                      sweep_ready,
    input logic                      sweep_halt,
    input logic                      post_request,
    input logic                      hist_ready,
    input logic                      hist_data_request,
    input set_state_e [SetCount-1:0] set_state,
    input logic                      restore_pending,

    // Observed for the testbench
    output logic apb_pready,
    output logic apb_pslverr,
    output logic push_seen,
    output logic refused_push_seen
);

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // A transfer holds its address, direction and data from SETUP to the end
  // of ACCESS. The master has its own reset, so a transfer may start or be
  // waiting while the block is in reset.
  logic                   apb_psel;
  logic                   apb_penable;
  logic                   apb_pwrite;
  logic [ApbAddrBits-1:0] apb_paddr;
  logic [ApbDataBits-1:0] apb_pwdata;
  logic [            3:0] apb_pstrb;

  always_ff @(posedge clk or negedge master_rst_n) begin
    if (!master_rst_n) begin
      apb_psel    <= 1'b0;
      apb_penable <= 1'b0;
      apb_pwrite  <= 1'b0;
      apb_paddr   <= '0;
      apb_pwdata  <= '0;
      apb_pstrb   <= '0;
    end else if (!apb_psel || (apb_penable && apb_pready)) begin
      apb_psel    <= start_request;
      apb_penable <= 1'b0;
      apb_pwrite  <= write;
      apb_paddr   <= addr;
      apb_pwdata  <= wdata;
      apb_pstrb   <= strb;
    end else begin
      apb_penable <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer, histogram RAM and result writer
  // ---------------------------------------------------------------------------
  // The command table answers a read in the next cycle. The histogram RAM
  // takes one register read at a time and answers it at any later cycle.
  logic regs_seq_table_read_valid;
  logic seq_regs_table_read_data_valid;
  logic regs_hist_read_valid;
  logic hist_regs_read_ready;
  logic hist_regs_read_data_valid;
  logic hist_outstanding_q;
  logic queue_wr_job_active;
  logic wr_queue_cmpl_valid;

  assign hist_regs_read_ready = hist_ready && !hist_outstanding_q;
  assign hist_regs_read_data_valid = hist_outstanding_q && hist_data_request;
  assign wr_queue_cmpl_valid = post_request && queue_wr_job_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_regs_table_read_data_valid <= 1'b0;
      hist_outstanding_q             <= 1'b0;
    end else begin
      seq_regs_table_read_data_valid <= regs_seq_table_read_valid;
      if (regs_hist_read_valid && hist_regs_read_ready) begin
        hist_outstanding_q <= 1'b1;
      end else if (hist_regs_read_data_valid) begin
        hist_outstanding_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  // Read data and the data paths behind them are not observed
  // verilator lint_off UNUSEDSIGNAL
  logic            [ApbDataBits-1:0] apb_prdata;
  logic                              irq;
  table_write_t                      regs_seq_table_write;
  table_write_t                      regs_seq_table_read;
  logic            [           31:0] regs_seq_watchdog;
  hist_host_addr_t                   regs_hist_read_addr;
  desc_t                             queue_sweep_job;
  logic                              queue_regs_cmpl_posted;
  // verilator lint_on UNUSEDSIGNAL

  logic                              regs_queue_push;
  desc_t                             regs_queue_desc;
  logic                              regs_queue_pop;
  logic                              regs_queue_resume;
  logic                              regs_engine_abort;
  logic                              queue_regs_full;
  logic                              queue_regs_cmpl_valid;
  cmpl_t                             queue_regs_cmpl;
  logic            [            3:0] queue_regs_desc_count;
  logic            [            4:0] queue_regs_cmpl_count;
  logic                              queue_regs_halted;
  logic                              queue_regs_job_active;
  logic                              queue_sweep_job_valid;
  logic                              regs_seq_table_write_valid;
  logic            [   SetCount-1:0] regs_hist_release;
  logic                              regs_seq_restore_discard;

  ryg_apb_regs u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_pprot                     (3'b000),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (apb_pready),
      .apb_pslverr                   (apb_pslverr),
      .irq                           (irq),
      .regs_queue_push               (regs_queue_push),
      .regs_queue_desc               (regs_queue_desc),
      .regs_queue_pop                (regs_queue_pop),
      .regs_queue_resume             (regs_queue_resume),
      .regs_engine_abort             (regs_engine_abort),
      .queue_regs_full               (queue_regs_full),
      .queue_regs_cmpl_valid         (queue_regs_cmpl_valid),
      .queue_regs_cmpl               (queue_regs_cmpl),
      .queue_regs_desc_count         (queue_regs_desc_count),
      .queue_regs_cmpl_count         (queue_regs_cmpl_count),
      .queue_regs_halted             (queue_regs_halted),
      .queue_regs_cmpl_posted        (queue_regs_cmpl_posted),
      .queue_regs_job_active         (queue_regs_job_active),
      .regs_seq_table_write_valid    (regs_seq_table_write_valid),
      .regs_seq_table_write          (regs_seq_table_write),
      .regs_seq_table_read_valid     (regs_seq_table_read_valid),
      .regs_seq_table_read           (regs_seq_table_read),
      .seq_regs_table_read_data_valid(seq_regs_table_read_data_valid),
      .seq_regs_table_read_data      (32'h0),
      .regs_seq_watchdog             (regs_seq_watchdog),
      .regs_hist_read_valid          (regs_hist_read_valid),
      .regs_hist_read_addr           (regs_hist_read_addr),
      .hist_regs_read_ready          (hist_regs_read_ready),
      .hist_regs_read_data_valid     (hist_regs_read_data_valid),
      .hist_regs_read_data           ('0),
      .regs_hist_release             (regs_hist_release),
      .hist_regs_set_state           (set_state),
      .hist_regs_saturated           (1'b0),
      .llr_regs_result               ('0),
      .sweep_regs_busy               (1'b0),
      .seq_regs_busy                 (1'b0),
      .dlt_regs_busy                 (1'b0),
      .hist_regs_busy                (1'b0),
      .llr_regs_busy                 (1'b0),
      .wr_regs_busy                  (1'b0),
      .fetch_regs_busy               (1'b0),
      .sweep_regs_page_done          (1'b0),
      .dlt_regs_read_done            (1'b0),
      .dlt_regs_stray_beat           (1'b0),
      .dlt_regs_stall                (1'b0),
      .seq_regs_dout_hold            (1'b0),
      .seq_regs_restore_pending      (restore_pending),
      .regs_seq_restore_discard      (regs_seq_restore_discard)
  );

  ryg_job_queue u_queue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_queue_push       (regs_queue_push),
      .regs_queue_desc       (regs_queue_desc),
      .regs_queue_pop        (regs_queue_pop),
      .regs_queue_resume     (regs_queue_resume),
      .regs_engine_abort     (regs_engine_abort),
      .queue_regs_full       (queue_regs_full),
      .queue_regs_cmpl_valid (queue_regs_cmpl_valid),
      .queue_regs_cmpl       (queue_regs_cmpl),
      .queue_regs_desc_count (queue_regs_desc_count),
      .queue_sweep_job_live  (),
      .queue_regs_cmpl_count (queue_regs_cmpl_count),
      .queue_regs_halted     (queue_regs_halted),
      .queue_regs_cmpl_posted(queue_regs_cmpl_posted),
      .queue_regs_job_active (queue_regs_job_active),
      .queue_wr_job_active   (queue_wr_job_active),
      .queue_sweep_job_valid (queue_sweep_job_valid),
      .queue_sweep_job       (queue_sweep_job),
      .sweep_queue_job_ready (sweep_ready),
      .sweep_queue_halt      (sweep_halt),
      .wr_queue_cmpl_valid   (wr_queue_cmpl_valid),
      .wr_queue_cmpl         ('0)
  );

  // ---------------------------------------------------------------------------
  // Register map of the specification
  // ---------------------------------------------------------------------------
  // Access kinds, plain codes so the bound checker takes them as bits
  localparam logic [1:0] KindPlain = 2'd0;
  localparam logic [1:0] KindTable = 2'd1;
  localparam logic [1:0] KindHist = 2'd2;

  localparam logic [ApbAddrBits-1:0] AddrCmd = 16'h0008;
  localparam int unsigned CommandBits = 8;

  function automatic logic core_mapped(logic [ApbAddrBits-1:0] a);
    case (a)
      16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0010, 16'h0014, 16'h0018, 16'h0020,
      16'h0024, 16'h0030, 16'h0034, 16'h0038, 16'h003C, 16'h0040, 16'h0050, 16'h0054,
      16'h0058, 16'h005C:
      return 1'b1;
      default: return (a >= 16'h0060) && (a <= 16'h007C);
    endcase
  endfunction

  function automatic logic core_writable(logic [ApbAddrBits-1:0] a);
    return (a == AddrCmd) || (a == 16'h0010) || (a == 16'h0014) || (a == 16'h0018);
  endfunction

  function automatic logic table_addr(logic [ApbAddrBits-1:0] a);
    return ((a >= 16'h0400) && (a <= 16'h04CC)) || ((a >= 16'h0500) && (a <= 16'h050C)) ||
        ((a >= 16'h0800) && (a <= 16'h09FC));
  endfunction

  function automatic logic desc_addr(logic [ApbAddrBits-1:0] a);
    return (a >= 16'h0100) && (a <= 16'h012C);
  endfunction

  function automatic logic hist_addr(logic [ApbAddrBits-1:0] a);
    return ((a >= 16'h0080) && (a <= 16'h008C)) || ((a >= 16'h1000) && (a <= 16'h1FFC));
  endfunction

  // Push refusal, interface specification section 5.1
  logic [6:0] reserved_slots;
  logic       push_refused_rule;
  logic       tables_locked;

  assign reserved_slots = 7'(queue_regs_job_active) + 7'(queue_regs_desc_count) +
      7'(u_queue.flush_count_q) + 7'(queue_regs_cmpl_count);
  assign push_refused_rule = (queue_regs_desc_count == 4'(DescFifoDepth)) ||
      (reserved_slots == 7'(CmplFifoDepth));
  assign tables_locked = queue_regs_job_active || (queue_regs_desc_count != '0) || restore_pending;

  // Outcome of the access in its SETUP cycle
  logic                   aligned;
  logic                   mapped;
  logic                   writable;
  logic                   cmd_write;
  logic                   cmd_several;
  logic                   expect_error;
  logic [            1:0] expect_kind;
  logic [CommandBits-1:0] expect_command;

  assign aligned = (apb_paddr[1:0] == 2'b00);
  assign mapped = aligned && (core_mapped(
      apb_paddr
  ) || table_addr(
      apb_paddr
  ) || desc_addr(
      apb_paddr
  ) || hist_addr(
      apb_paddr
  ));
  assign writable = core_writable(apb_paddr) || table_addr(apb_paddr) || desc_addr(apb_paddr);
  assign cmd_write = apb_pwrite && (apb_paddr == AddrCmd);
  assign cmd_several = ($countones(apb_pwdata) > 1);

  always_comb begin
    expect_error = !mapped;
    if (apb_pwrite) begin
      if ((apb_pstrb != 4'hF) || !writable) begin
        expect_error = 1'b1;
      end
      if (table_addr(apb_paddr) && tables_locked) begin
        expect_error = 1'b1;
      end
      if (cmd_write && cmd_several) begin
        expect_error = 1'b1;
      end
      if (cmd_write && (apb_pwdata == 32'h1) && push_refused_rule) begin
        expect_error = 1'b1;
      end
    end

    expect_kind = KindPlain;
    if (!apb_pwrite && !expect_error && table_addr(apb_paddr)) begin
      expect_kind = KindTable;
    end
    if (!apb_pwrite && !expect_error && hist_addr(apb_paddr)) begin
      expect_kind = KindHist;
    end

    // DISCARD_RESTORE has no effect while a job is active
    expect_command = '0;
    if (cmd_write && !expect_error) begin
      expect_command = apb_pwdata[CommandBits-1:0];
      if (queue_regs_job_active) begin
        expect_command[CommandBits-1] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transfer tracking
  // ---------------------------------------------------------------------------
  // An access is decoded in the first cycle out of reset in which it is
  // selected and not yet decoded, which is its SETUP cycle unless it started
  // during reset.
  logic                   decoded_q;
  logic                   decode;
  logic [            1:0] kind_q;
  logic                   error_q;
  logic [            1:0] wait_q;
  logic                   hist_data_q;
  logic [CommandBits-1:0] command_q;
  logic                   push_refused_q;
  logic                   table_write_q;
  logic                   past_valid_q;

  assign decode = apb_psel && !decoded_q;
  assign push_seen = regs_queue_push;
  assign refused_push_seen = push_refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_q      <= 1'b0;
      kind_q         <= KindPlain;
      error_q        <= 1'b0;
      wait_q         <= '0;
      hist_data_q    <= 1'b0;
      command_q      <= '0;
      push_refused_q <= 1'b0;
      table_write_q  <= 1'b0;
      past_valid_q   <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      command_q <= decode ? expect_command : '0;
      push_refused_q <= decode && cmd_write && (apb_pstrb == 4'hF) && (apb_pwdata == 32'h1) &&
          push_refused_rule;
      table_write_q <= decode && apb_pwrite && !expect_error && table_addr(apb_paddr);
      hist_data_q <= hist_regs_read_data_valid;
      if (decode) begin
        decoded_q <= 1'b1;
        kind_q    <= expect_kind;
        error_q   <= expect_error;
        wait_q    <= '0;
      end else if (apb_pready) begin
        decoded_q <= 1'b0;
      end else if (decoded_q && (wait_q != '1)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Internal state used by the inductive lemmas
  // ---------------------------------------------------------------------------
  logic [2:0] apb_state_q;
  logic       pready_q;
  logic       pslverr_q;
  logic       table_read_valid_q;
  logic       hist_read_valid_q;
  logic       job_active_q;
  logic       halted_q;
  logic       offer_q;
  logic       full_q;
  logic [4:0] flush_count_q;
  logic [4:0] reserved_q;
  logic [3:0] desc_fifo_count;
  logic [4:0] id_fifo_count;
  logic [4:0] cmpl_fifo_count;
  logic [2:0] desc_read_ptr;
  logic [2:0] desc_write_ptr;
  logic [3:0] id_read_ptr;
  logic [3:0] id_write_ptr;
  logic [3:0] cmpl_read_ptr;
  logic [3:0] cmpl_write_ptr;
  logic       irq_overflow;

  assign irq_overflow       = u_dut.irq_status_q[1];
  assign apb_state_q        = u_dut.apb_state_q;
  assign pready_q           = u_dut.pready_q;
  assign pslverr_q          = u_dut.pslverr_q;
  assign table_read_valid_q = u_dut.table_read_valid_q;
  assign hist_read_valid_q  = u_dut.hist_read_valid_q;
  assign job_active_q       = u_queue.job_active_q;
  assign halted_q           = u_queue.halted_q;
  assign offer_q            = u_queue.offer_q;
  assign full_q             = u_queue.full_q;
  assign flush_count_q      = u_queue.flush_count_q;
  assign reserved_q         = u_queue.reserved_q;
  assign desc_fifo_count    = u_queue.u_desc_fifo.count_q;
  assign id_fifo_count      = u_queue.u_id_fifo.count_q;
  assign cmpl_fifo_count    = u_queue.u_cmpl_fifo.count_q;
  assign desc_read_ptr      = u_queue.u_desc_fifo.read_ptr_q;
  assign desc_write_ptr     = u_queue.u_desc_fifo.write_ptr_q;
  assign id_read_ptr        = u_queue.u_id_fifo.read_ptr_q;
  assign id_write_ptr       = u_queue.u_id_fifo.write_ptr_q;
  assign cmpl_read_ptr      = u_queue.u_cmpl_fifo.read_ptr_q;
  assign cmpl_write_ptr     = u_queue.u_cmpl_fifo.write_ptr_q;

  // Register file states
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateReply = 3'd1;
  localparam logic [2:0] StateTableWait = 3'd2;
  localparam logic [2:0] StateHistRequest = 3'd3;
  localparam logic [2:0] StateHistWait = 3'd4;

  // Command pulses, CLEAR_COUNTERS left out because it has no pulse
  logic [CommandBits-2:0] command_pulses;

  assign command_pulses = {
    regs_seq_restore_discard,
    regs_hist_release,
    regs_queue_resume,
    regs_queue_pop,
    regs_engine_abort,
    regs_queue_push
  };

  // Design state in each cycle of a table read and of a histogram read
  logic table_phase_ok;
  logic hist_phase_ok;

  always_comb begin
    case (wait_q)
      2'd0: begin
        table_phase_ok = (apb_state_q == StateTableWait) && table_read_valid_q &&
            !seq_regs_table_read_data_valid;
      end
      2'd1: begin
        table_phase_ok = (apb_state_q == StateTableWait) && !table_read_valid_q &&
            seq_regs_table_read_data_valid;
      end
      2'd2: begin
        table_phase_ok = (apb_state_q == StateReply) && !table_read_valid_q &&
            !seq_regs_table_read_data_valid;
      end
      default: table_phase_ok = 1'b0;
    endcase

    case (apb_state_q)
      StateHistRequest: hist_phase_ok = hist_read_valid_q && !hist_outstanding_q && !hist_data_q;
      StateHistWait: hist_phase_ok = !hist_read_valid_q && hist_outstanding_q && !hist_data_q;
      StateReply: hist_phase_ok = !hist_read_valid_q && !hist_outstanding_q && hist_data_q;
      default: hist_phase_ok = 1'b0;
    endcase
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n && !master_rst_n);
    end else begin
      assume (master_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!rst_n) begin
      p_reset_quiet : assert (!apb_pready);
    end
  end

  always_comb begin
    if (rst_n) begin
      // PREADY: once per access, in ACCESS, after the stated wait states
      p_ready_access : assert (!apb_pready || (apb_psel && apb_penable && decoded_q));
      p_ready_plain :
      assert (!(decoded_q && (kind_q == KindPlain)) || (apb_pready == (wait_q == 2'd0)));
      p_ready_table :
      assert (!(decoded_q && (kind_q == KindTable)) || (apb_pready == (wait_q == 2'd2)));
      p_ready_hist : assert (!(decoded_q && (kind_q == KindHist)) || (apb_pready == hist_data_q));

      // PSLVERR exactly when the specification refuses the access
      p_error_ready : assert (!apb_pslverr || apb_pready);
      p_error_rule : assert (!apb_pready || (apb_pslverr == error_q));

      // Commands: one at a time, exactly the bit written, none when refused
      p_command_onehot : assert ($countones(command_pulses) <= 1);
      p_command : assert (command_pulses == {command_q[7:5], command_q[3:0]});
      p_push_room : assert (!regs_queue_push || !queue_regs_full);
      p_overflow_irq : assert (!push_refused_q || irq_overflow);
      p_table_write : assert (regs_seq_table_write_valid == table_write_q);

      // Inductive lemmas, register file and transfer
      l_state : assert ((apb_state_q == StateIdle) == !decoded_q);
      l_access : assert (!decoded_q || (apb_psel && apb_penable));
      l_ready : assert (pready_q == (apb_state_q == StateReply));
      l_error : assert (!decoded_q || (pslverr_q == error_q));
      l_plain :
      assert (!(decoded_q && (kind_q == KindPlain)) ||
          ((apb_state_q == StateReply) && (wait_q == 2'd0)));
      l_table : assert (!(decoded_q && (kind_q == KindTable)) || table_phase_ok);
      l_table_idle :
      assert ((decoded_q && (kind_q == KindTable)) ||
          (!table_read_valid_q && !seq_regs_table_read_data_valid));
      l_hist : assert (!(decoded_q && (kind_q == KindHist)) || hist_phase_ok);
      l_hist_idle :
      assert ((decoded_q && (kind_q == KindHist)) ||
          (!hist_read_valid_q && !hist_outstanding_q && !hist_data_q));
      l_kind : assert (kind_q != 2'd3);

      // Inductive lemmas, job queue
      l_desc_fifo :
      assert ((desc_fifo_count <= 4'(DescFifoDepth)) &&
          (desc_write_ptr == desc_read_ptr + 3'(desc_fifo_count)));
      l_id_fifo :
      assert ((id_fifo_count == flush_count_q + 5'(desc_fifo_count)) &&
          (id_write_ptr == id_read_ptr + 4'(id_fifo_count)));
      l_cmpl_fifo : assert (cmpl_write_ptr == cmpl_read_ptr + 4'(cmpl_fifo_count));
      l_reserved :
      assert ((7'(reserved_q) == reserved_slots) && (reserved_slots <= 7'(CmplFifoDepth)));
      l_full : assert (full_q == push_refused_rule);
      l_offer :
      assert (offer_q == ((desc_fifo_count != '0) && !job_active_q && !halted_q &&
          (flush_count_q == '0)));
    end
  end
`endif

endmodule
