// =============================================================================
// ryg_hist_ram.sv
// Histogram sets, clear, saturating update and readback
// =============================================================================

module ryg_hist_ram
  import ryg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sweep_unit_stop,
    input logic regs_engine_abort,

    // Set ownership
    input  logic sweep_hist_acquire,
    input  logic sweep_hist_hold,
    output logic hist_sweep_set_ready,
    output logic hist_sweep_set_index,
    output logic hist_sweep_set_owned,
    input  logic sweep_hist_drain,
    output logic hist_sweep_update_idle,
    output logic hist_sweep_saturated,

    // Updates
    input  logic         dlt_hist_update_valid,
    output logic         hist_dlt_update_ready,
    input  hist_update_t dlt_hist_update,
    output logic         hist_dlt_set_ready,

    // LLR stream
    input  logic                        llr_hist_read_valid,
    output logic                        hist_llr_read_ready,
    input  logic      [BinAddrBits-1:0] llr_hist_read_bin,
    output logic                        hist_llr_read_data_valid,
    output bin_pair_t                   hist_llr_read_data,

    // Writer stream and release
    input  logic                        wr_hist_read_valid,
    output logic                        hist_wr_read_ready,
    input  logic      [BinAddrBits-1:0] wr_hist_read_bin,
    output logic                        hist_wr_read_data_valid,
    output bin_pair_t                   hist_wr_read_data,
    input  logic                        wr_hist_release,

    // Register readback and release
    input  logic                           regs_hist_read_valid,
    input  hist_host_addr_t                regs_hist_read_addr,
    output logic                           hist_regs_read_ready,
    output logic                           hist_regs_read_data_valid,
    output logic            [ BinBits-1:0] hist_regs_read_data,
    input  logic            [SetCount-1:0] regs_hist_release,
    output set_state_e      [SetCount-1:0] hist_regs_set_state,
    output logic                           hist_regs_saturated,
    output logic                           hist_regs_busy
);

  // ---------------------------------------------------------------------------
  // Sizes and encodings
  // ---------------------------------------------------------------------------
  localparam int unsigned BinIndexBits = $clog2(BinCount);
  localparam int unsigned WordBits = 2 * BinBits;
  localparam logic [BinIndexBits-1:0] ClearLast = BinIndexBits'(BinCount - 1);

  typedef enum logic {
    StreamLlr = 1'b0,
    StreamWr  = 1'b1
  } stream_e;

  typedef logic [BinIndexBits-1:0] bin_index_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  // Set ownership
  set_state_e      [   SetCount-1:0]               set_state_q;
  set_state_e      [   SetCount-1:0]               set_state_d;
  logic                                            recent_set_q;
  logic                                            recent_set_d;
  logic                                            hold_q;
  logic                                            acquire_wait_q;
  logic                                            acquire_wait_d;
  logic                                            acquire_request;
  logic                                            acquire_take;
  logic                                            acquire_set;
  logic                                            owned_release;
  logic                                            owned_drain;
  logic                                            owned_d;
  logic                                            set_ready_d;

  // Status
  logic                                            set_owned_q;
  logic                                            set_ready_q;
  logic                                            busy_q;

  // Clear
  logic                                            abort_q;
  logic                                            clear_cancel;
  logic                                            clear_active_q;
  logic                                            clear_active_d;
  bin_index_t                                      clear_addr_q;
  logic                                            cleared_q;
  logic                                            cleared_d;
  logic                                            clear_issue;

  // Saturation and above-range counts
  logic            [   SetCount-1:0]               saturated_q;
  logic            [   SetCount-1:0]               saturated_d;
  bin_pair_t       [   SetCount-1:0]               above_q;

  // Update input and read-modify-write
  logic                                            update_wait_q;
  logic                                            update_wait_d;
  hist_update_t                                    update_waiting_q;
  logic                                            update_waiting_set_q;
  logic                                            update_waiting_above;
  logic                                            update_accept;
  logic                                            update_issue;
  logic                                            update_ready_q;
  logic                                            update_idle_q;
  logic                                            update_idle_d;
  logic                                            rmw_valid_s1_q;
  logic                                            rmw_valid_s2_q;
  logic                                            rmw_valid_s3_q;
  logic                                            rmw_busy;
  hist_update_t                                    rmw_update_q;
  logic                                            rmw_set_q;
  logic                                            rmw_above;
  logic            [   SetCount-1:0]               rmw_above_s2_q;
  logic            [   SetCount-1:0]               rmw_bank_s2_q;
  bin_pair_t                                       rmw_old_s2;
  logic            [      BinBits:0]               rmw_sum_a_s2;
  logic            [      BinBits:0]               rmw_sum_b_s2;
  bin_pair_t                                       rmw_sum_s3_q;
  logic                                            rmw_carry_a_s3_q;
  logic                                            rmw_carry_b_s3_q;
  bin_pair_t                                       rmw_result_s3;
  logic                                            rmw_saturate_s3_q;
  logic                                            saturated_pulse_q;
  logic                                            saturated_owned_q;

  // Streams
  stream_e                                         stream_owner_q;
  stream_e                                         stream_owner_d;
  logic                                            stream_owner_valid;
  logic                                            stream_other_valid;
  logic                                            stream_owner_fire;
  logic                                            llr_ready_q;
  logic                                            wr_ready_q;
  logic                                            stream_port_free_d;
  logic                                            stream_fire;
  stream_e                                         stream_requester;
  logic            [BinAddrBits-1:0]               stream_bin;
  logic                                            stream_above;
  logic                                            stream_valid_s1_q;
  stream_e                                         stream_requester_s1_q;
  logic                                            stream_above_s1_q;
  logic                                            stream_set_s1_q;
  logic                                            llr_data_valid_q;
  logic                                            wr_data_valid_q;
  logic                                            stream_above_s2_q;
  logic                                            stream_set_s2_q;
  bin_pair_t                                       stream_data_s2;

  // Register reads
  logic                                            apb_ready_q;
  logic                                            apb_pending_q;
  logic                                            apb_pending_d;
  hist_host_addr_t                                 apb_addr_q;
  logic                                            apb_set_d;
  logic                                            apb_accept;
  logic                                            apb_issue;
  logic                                            apb_above_d;
  logic                                            apb_valid_s1_q;
  logic                                            apb_valid_s2_q;
  hist_host_addr_t                                 apb_addr_s1_q;
  hist_host_addr_t                                 apb_addr_s2_q;
  bin_pair_t                                       apb_word_s2;
  logic                                            apb_data_valid_q;
  logic            [    BinBits-1:0]               apb_data_q;

  // Banks
  logic            [   SetCount-1:0]               bank_update_write;
  logic            [   SetCount-1:0]               bank_apb_read;
  logic            [   SetCount-1:0]               bank_stream_read;
  logic            [   SetCount-1:0]               bank_update_read;
  logic            [   SetCount-1:0]               bank_clear_write;
  logic            [   SetCount-1:0]               bank_enable;
  logic            [   SetCount-1:0]               bank_write;
  bin_index_t      [   SetCount-1:0]               bank_addr;
  logic            [   SetCount-1:0][WordBits-1:0] bank_write_data;
  logic            [   SetCount-1:0][WordBits-1:0] bank_read_data;
  logic            [   SetCount-1:0]               bank_read_s1_q;
  bin_pair_t       [   SetCount-1:0]               bank_word_q;

  // ---------------------------------------------------------------------------
  // Set ownership
  // ---------------------------------------------------------------------------
  // Only one set is FILL or DRAIN at a time, and it is always the one taken
  // last, so recent_set_q names the owned set as well.
  assign acquire_request = (sweep_hist_acquire || acquire_wait_q) && !sweep_unit_stop;
  assign acquire_take = acquire_request &&
      ((set_state_q[0] == SetFree) || (set_state_q[1] == SetFree));
  assign acquire_set = (set_state_q[!recent_set_q] == SetFree) ? !recent_set_q : recent_set_q;
  assign acquire_wait_d = acquire_request && !acquire_take;

  assign owned_release = wr_hist_release &&
      ((set_state_q[recent_set_q] == SetFill) || (set_state_q[recent_set_q] == SetDrain));
  assign owned_drain = sweep_hist_drain && (set_state_q[recent_set_q] == SetFill);

  always_comb begin
    set_state_d  = set_state_q;
    recent_set_d = recent_set_q;

    for (int unsigned set = 0; set < SetCount; set++) begin
      if ((set_state_q[set] == SetHeld) && regs_hist_release[set]) begin
        set_state_d[set] = SetFree;
      end
    end

    if (owned_release) begin
      set_state_d[recent_set_q] = hold_q ? SetHeld : SetFree;
    end else if (owned_drain) begin
      set_state_d[recent_set_q] = SetDrain;
    end

    if (acquire_take) begin
      set_state_d[acquire_set] = SetFill;
      recent_set_d = acquire_set;
    end
  end

  assign owned_d = (set_state_d[recent_set_d] == SetFill) ||
      (set_state_d[recent_set_d] == SetDrain);

  // Reset to set 1 so that set 0 is the least recently filled after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_state_q    <= '{default: SetFree};
      recent_set_q   <= 1'b1;
      acquire_wait_q <= 1'b0;
    end else begin
      set_state_q    <= set_state_d;
      recent_set_q   <= recent_set_d;
      acquire_wait_q <= acquire_wait_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (sweep_hist_acquire) begin
      hold_q <= sweep_hist_hold;
    end
  end

  // ---------------------------------------------------------------------------
  // Clear
  // ---------------------------------------------------------------------------
  // The clear waits for the update path to empty, so a late update of an
  // aborted job never lands behind the clear pointer. Only an abort cancels
  // it, so a job stopped by an error leaves its set cleared in full. The abort
  // is kept one more cycle because a set taken in the abort cycle starts a
  // clear that no later stop reaches.
  assign clear_cancel = regs_engine_abort || abort_q;
  assign clear_issue = clear_active_q && !update_wait_q && !rmw_busy &&
      !bank_apb_read[recent_set_q] && !bank_stream_read[recent_set_q];

  always_comb begin
    clear_active_d = clear_active_q;
    cleared_d      = cleared_q;
    if (clear_issue && (clear_addr_q == ClearLast)) begin
      clear_active_d = 1'b0;
      cleared_d      = 1'b1;
    end
    if (clear_cancel || (set_state_d[recent_set_d] != SetFill)) begin
      clear_active_d = 1'b0;
    end
    if (set_state_d[recent_set_d] != SetFill) begin
      cleared_d = 1'b0;
    end
    if (acquire_take) begin
      clear_active_d = 1'b1;
      cleared_d      = 1'b0;
    end
  end

  assign set_ready_d = cleared_d && (set_state_d[recent_set_d] == SetFill);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q        <= 1'b0;
      clear_active_q <= 1'b0;
      cleared_q      <= 1'b0;
    end else begin
      abort_q        <= regs_engine_abort;
      clear_active_q <= clear_active_d;
      cleared_q      <= cleared_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_addr_q <= '0;
    end else if (acquire_take) begin
      clear_addr_q <= '0;
    end else if (clear_issue) begin
      clear_addr_q <= clear_addr_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Update input stage
  // ---------------------------------------------------------------------------
  // One update is in the read-modify-write at a time and the next one waits
  // in a holding register until the previous one is written. A read brings
  // at most three updates, so this never limits the sweep, and back-to-back
  // updates of one bin need no forwarding.
  assign update_accept = dlt_hist_update_valid && update_ready_q;
  assign update_waiting_above = update_waiting_q.bin[BinAddrBits-1];
  assign update_issue = update_wait_q && !rmw_busy &&
      (update_waiting_above ||
       (!bank_apb_read[update_waiting_set_q] && !bank_stream_read[update_waiting_set_q]));
  assign update_wait_d = (update_wait_q && !update_issue) || update_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_wait_q  <= 1'b0;
      update_ready_q <= 1'b0;
    end else begin
      update_wait_q  <= update_wait_d;
      update_ready_q <= set_ready_d && !update_wait_d;
    end
  end

  always_ff @(posedge clk) begin
    if (update_accept) begin
      update_waiting_q     <= dlt_hist_update;
      update_waiting_set_q <= recent_set_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write
  // ---------------------------------------------------------------------------
  // The issue cycle reads the bank, s1 registers the word, s2 adds and s3
  // writes back
  assign rmw_busy  = rmw_valid_s1_q || rmw_valid_s2_q || rmw_valid_s3_q;
  assign rmw_above = rmw_update_q.bin[BinAddrBits-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_valid_s1_q <= 1'b0;
      rmw_valid_s2_q <= 1'b0;
      rmw_valid_s3_q <= 1'b0;
    end else begin
      rmw_valid_s1_q <= update_issue;
      rmw_valid_s2_q <= rmw_valid_s1_q;
      rmw_valid_s3_q <= rmw_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (update_issue) begin
      rmw_update_q <= update_waiting_q;
      rmw_set_q    <= update_waiting_set_q;
    end
  end

  // Word choice, decoded in s1
  always_ff @(posedge clk) begin
    if (rmw_valid_s1_q) begin
      for (int unsigned set = 0; set < SetCount; set++) begin
        rmw_above_s2_q[set] <= rmw_above && (rmw_set_q == 1'(set));
        rmw_bank_s2_q[set]  <= !rmw_above && (rmw_set_q == 1'(set));
      end
    end
  end

  always_comb begin
    rmw_old_s2 = '0;
    for (int unsigned set = 0; set < SetCount; set++) begin
      rmw_old_s2 = rmw_old_s2 | (rmw_above_s2_q[set] ? above_q[set] : '0)
                 | (rmw_bank_s2_q[set] ? bank_word_q[set] : '0);
    end
  end

  // Saturating add, with the saturation applied to the s3 word
  assign rmw_sum_a_s2 = {1'b0, rmw_old_s2.a} + (BinBits + 1)'(rmw_update_q.add_a);
  assign rmw_sum_b_s2 = {1'b0, rmw_old_s2.b} + (BinBits + 1)'(rmw_update_q.add_b);

  always_ff @(posedge clk) begin
    if (rmw_valid_s2_q) begin
      rmw_sum_s3_q.a   <= rmw_sum_a_s2[BinBits-1:0];
      rmw_sum_s3_q.b   <= rmw_sum_b_s2[BinBits-1:0];
      rmw_carry_a_s3_q <= rmw_sum_a_s2[BinBits];
      rmw_carry_b_s3_q <= rmw_sum_b_s2[BinBits];
    end
  end

  assign rmw_result_s3.a = rmw_carry_a_s3_q ? BinMax : rmw_sum_s3_q.a;
  assign rmw_result_s3.b = rmw_carry_b_s3_q ? BinMax : rmw_sum_s3_q.b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_saturate_s3_q <= 1'b0;
    end else if (rmw_valid_s2_q) begin
      rmw_saturate_s3_q <= rmw_sum_a_s2[BinBits] || rmw_sum_b_s2[BinBits];
    end
  end

  // ---------------------------------------------------------------------------
  // Above-range counts and saturation flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '0;
    end else begin
      for (int unsigned set = 0; set < SetCount; set++) begin
        if (acquire_take && (acquire_set == 1'(set))) begin
          above_q[set] <= '0;
        end else if (rmw_valid_s3_q && rmw_above && (rmw_set_q == 1'(set))) begin
          above_q[set] <= rmw_result_s3;
        end
      end
    end
  end

  always_comb begin
    saturated_d = saturated_q;
    if (rmw_valid_s3_q && rmw_saturate_s3_q) begin
      saturated_d[rmw_set_q] = 1'b1;
    end
    if (acquire_take) begin
      saturated_d[acquire_set] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q       <= '0;
      saturated_pulse_q <= 1'b0;
      saturated_owned_q <= 1'b0;
    end else begin
      saturated_q       <= saturated_d;
      saturated_pulse_q <= rmw_valid_s3_q && rmw_saturate_s3_q;
      saturated_owned_q <= owned_d && saturated_d[recent_set_d];
    end
  end

  // ---------------------------------------------------------------------------
  // Stream arbitration
  // ---------------------------------------------------------------------------
  // The readies are flops, so the owner is chosen a cycle ahead. Ownership
  // passes after every transfer while the other requester waits.
  assign stream_owner_valid = (stream_owner_q == StreamLlr) ? llr_hist_read_valid
                                                            : wr_hist_read_valid;
  assign stream_other_valid = (stream_owner_q == StreamLlr) ? wr_hist_read_valid
                                                            : llr_hist_read_valid;
  assign stream_owner_fire = (llr_hist_read_valid && llr_ready_q) ||
      (wr_hist_read_valid && wr_ready_q);
  assign stream_owner_d = (stream_other_valid && (!stream_owner_valid || stream_owner_fire)) ?
      stream_e'(!stream_owner_q) : stream_owner_q;

  // A stream read is promised the DRAIN bank only when no register read or
  // update write will need it in the next cycle.
  assign stream_port_free_d = (set_state_d[recent_set_d] == SetDrain) &&
      !(apb_pending_d && !apb_above_d && (apb_set_d == recent_set_d)) &&
      !(rmw_valid_s2_q && !rmw_above && (rmw_set_q == recent_set_d));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_owner_q <= StreamLlr;
      llr_ready_q    <= 1'b0;
      wr_ready_q     <= 1'b0;
    end else begin
      stream_owner_q <= stream_owner_d;
      llr_ready_q    <= stream_port_free_d && (stream_owner_d == StreamLlr);
      wr_ready_q     <= stream_port_free_d && (stream_owner_d == StreamWr);
    end
  end

  // ---------------------------------------------------------------------------
  // Stream reads
  // ---------------------------------------------------------------------------
  assign stream_fire = stream_owner_fire;
  assign stream_requester = wr_ready_q ? StreamWr : StreamLlr;
  assign stream_bin = wr_ready_q ? wr_hist_read_bin : llr_hist_read_bin;
  assign stream_above = stream_bin[BinAddrBits-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_s1_q <= 1'b0;
      llr_data_valid_q  <= 1'b0;
      wr_data_valid_q   <= 1'b0;
    end else begin
      stream_valid_s1_q <= stream_fire;
      llr_data_valid_q  <= stream_valid_s1_q && (stream_requester_s1_q == StreamLlr);
      wr_data_valid_q   <= stream_valid_s1_q && (stream_requester_s1_q == StreamWr);
    end
  end

  always_ff @(posedge clk) begin
    if (stream_fire) begin
      stream_requester_s1_q <= stream_requester;
      stream_above_s1_q     <= stream_above;
      stream_set_s1_q       <= recent_set_q;
    end
    if (stream_valid_s1_q) begin
      stream_above_s2_q <= stream_above_s1_q;
      stream_set_s2_q   <= stream_set_s1_q;
    end
  end

  assign stream_data_s2 = stream_above_s2_q ? above_q[stream_set_s2_q]
                                            : bank_word_q[stream_set_s2_q];

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------
  // A register read waits only for an update write of its bank, which takes
  // one cycle in four, so it is issued at most two cycles after it is taken
  // and its data is valid at most five cycles after it is taken.
  assign apb_accept = regs_hist_read_valid && apb_ready_q;
  assign apb_issue = apb_pending_q &&
      (apb_addr_q.bin[BinAddrBits-1] || !bank_update_write[apb_addr_q.set_index]);
  assign apb_pending_d = (apb_pending_q && !apb_issue) || apb_accept;
  assign apb_set_d = apb_accept ? regs_hist_read_addr.set_index : apb_addr_q.set_index;
  assign apb_above_d = apb_accept ? regs_hist_read_addr.bin[BinAddrBits-1]
                                  : apb_addr_q.bin[BinAddrBits-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q      <= 1'b0;
      apb_pending_q    <= 1'b0;
      apb_valid_s1_q   <= 1'b0;
      apb_valid_s2_q   <= 1'b0;
      apb_data_valid_q <= 1'b0;
    end else begin
      apb_ready_q      <= !apb_pending_d;
      apb_pending_q    <= apb_pending_d;
      apb_valid_s1_q   <= apb_issue;
      apb_valid_s2_q   <= apb_valid_s1_q;
      apb_data_valid_q <= apb_valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_accept) begin
      apb_addr_q <= regs_hist_read_addr;
    end
    if (apb_issue) begin
      apb_addr_s1_q <= apb_addr_q;
    end
    if (apb_valid_s1_q) begin
      apb_addr_s2_q <= apb_addr_s1_q;
    end
  end

  assign apb_word_s2 = apb_addr_s2_q.bin[BinAddrBits-1] ? above_q[apb_addr_s2_q.set_index]
                                                         : bank_word_q[apb_addr_s2_q.set_index];

  always_ff @(posedge clk) begin
    if (apb_valid_s2_q) begin
      apb_data_q <= apb_addr_s2_q.context_b ? apb_word_s2.b : apb_word_s2.a;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank ports
  // ---------------------------------------------------------------------------
  // Priority on a bank: update write, register read, stream read, update
  // read, clear. Stream reads and updates use different banks in normal
  // operation, the order only matters for protocol errors.
  for (genvar set = 0; set < SetCount; set++) begin : g_bank
    localparam logic BankIndex = 1'(unsigned'(set));

    assign bank_update_write[set] = rmw_valid_s3_q && !rmw_above && (rmw_set_q == BankIndex);
    assign bank_apb_read[set] = apb_issue && !apb_addr_q.bin[BinAddrBits-1] &&
        (apb_addr_q.set_index == BankIndex);
    assign bank_stream_read[set] = stream_fire && !stream_above && (recent_set_q == BankIndex);
    assign bank_update_read[set] = update_issue && !update_waiting_above &&
        (update_waiting_set_q == BankIndex);
    assign bank_clear_write[set] = clear_issue && (recent_set_q == BankIndex);

    assign bank_write[set] = bank_update_write[set] || bank_clear_write[set];
    assign bank_enable[set] = bank_write[set] || bank_apb_read[set] || bank_stream_read[set] ||
        bank_update_read[set];

    always_comb begin
      if (bank_update_write[set]) begin
        bank_addr[set] = rmw_update_q.bin[BinIndexBits-1:0];
      end else if (bank_apb_read[set]) begin
        bank_addr[set] = apb_addr_q.bin[BinIndexBits-1:0];
      end else if (bank_stream_read[set]) begin
        bank_addr[set] = stream_bin[BinIndexBits-1:0];
      end else if (bank_update_read[set]) begin
        bank_addr[set] = update_waiting_q.bin[BinIndexBits-1:0];
      end else begin
        bank_addr[set] = clear_addr_q;
      end
    end

    assign bank_write_data[set] = bank_update_write[set] ? WordBits'(rmw_result_s3) : '0;

    ryg_ram_1p #(
        .Depth(BinCount),
        .Width(WordBits)
    ) u_ram (
        .clk       (clk),
        .enable    (bank_enable[set]),
        .write     (bank_write[set]),
        .addr      (bank_addr[set]),
        .write_data(bank_write_data[set]),
        .write_mask({WordBits{1'b1}}),
        .read_data (bank_read_data[set])
    );

    // Macro output registered before any use
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_read_s1_q[set] <= 1'b0;
      end else begin
        bank_read_s1_q[set] <= bank_enable[set] && !bank_write[set];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_read_s1_q[set]) begin
        bank_word_q[set] <= bank_read_data[set];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // The update path counts as busy while the clear runs, so a stopped job
  // drains its set only once the clear has ended.
  assign update_idle_d = !update_wait_d && !update_issue && !rmw_valid_s1_q && !rmw_valid_s2_q &&
      !clear_active_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_owned_q   <= 1'b0;
      set_ready_q   <= 1'b0;
      busy_q        <= 1'b0;
      update_idle_q <= 1'b1;
    end else begin
      set_owned_q   <= owned_d;
      set_ready_q   <= set_ready_d;
      busy_q        <= clear_active_d || acquire_wait_d;
      update_idle_q <= update_idle_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign hist_sweep_set_ready      = set_ready_q;
  assign hist_dlt_set_ready        = set_ready_q;
  assign hist_sweep_set_index      = recent_set_q;
  assign hist_sweep_set_owned      = set_owned_q;
  assign hist_sweep_update_idle    = update_idle_q;
  assign hist_sweep_saturated      = saturated_owned_q;
  assign hist_dlt_update_ready     = update_ready_q;

  assign hist_llr_read_ready       = llr_ready_q;
  assign hist_llr_read_data_valid  = llr_data_valid_q;
  assign hist_llr_read_data        = stream_data_s2;
  assign hist_wr_read_ready        = wr_ready_q;
  assign hist_wr_read_data_valid   = wr_data_valid_q;
  assign hist_wr_read_data         = stream_data_s2;

  assign hist_regs_read_ready      = apb_ready_q;
  assign hist_regs_read_data_valid = apb_data_valid_q;
  assign hist_regs_read_data       = apb_data_q;
  assign hist_regs_set_state       = set_state_q;
  assign hist_regs_saturated       = saturated_pulse_q;
  assign hist_regs_busy            = busy_q;

endmodule
