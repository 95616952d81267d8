// =============================================================================
// ryg_cover_sweep_chk.sv
// Cover points of the sweep controller
// =============================================================================

module ryg_cover_sweep_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the structs they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    input logic         queue_sweep_job_valid,
    input desc_t        queue_sweep_job,
    input logic         sweep_queue_job_ready,
    input logic         sweep_seq_req_valid,
    input seq_req_t     sweep_seq_req,
    input logic         seq_sweep_req_ready,
    input level_entry_t seq_sweep_level_entry,
    input logic         sweep_wr_job_valid,
    input logic         wr_sweep_job_ready,
    input job_end_t     sweep_wr_job,
    input desc_t        desc_q
    // verilator lint_on UNUSEDSIGNAL
);

  logic job_take;
  logic read_take;
  logic job_end;

  assign job_take  = queue_sweep_job_valid && sweep_queue_job_ready;
  assign read_take = sweep_seq_req_valid && seq_sweep_req_ready && (sweep_seq_req.op == SeqOpRead);
  assign job_end   = sweep_wr_job_valid && wr_sweep_job_ready && (sweep_wr_job.status == StatusOk);

  // ---------------------------------------------------------------------------
  // Previous read
  // ---------------------------------------------------------------------------
  logic                        read_seen_q;
  logic signed [LevelBits-1:0] read_level_q;
  logic        [  RowBits-1:0] read_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q  <= 1'b0;
      read_level_q <= '0;
      read_row_q   <= '0;
    end else if (read_take) begin
      read_seen_q  <= 1'b1;
      read_level_q <= sweep_seq_req.level;
      read_row_q   <= sweep_seq_req.row;
    end
  end

  // ---------------------------------------------------------------------------
  // Orders, modes, encodings and offsets
  // ---------------------------------------------------------------------------
  c_order_ascending :
  cover property (@(posedge clk) read_take && (sweep_seq_req.ctx.order == OrderAscending));
  c_order_descending :
  cover property (@(posedge clk) read_take && (sweep_seq_req.ctx.order == OrderDescending));
  c_order_bisecting :
  cover property (@(posedge clk) read_take && (sweep_seq_req.ctx.order == OrderBisecting));

  c_mode_slc :
  cover property (@(posedge clk) read_take && (sweep_seq_req.mode == ModeSlc));
  c_mode_mlc :
  cover property (@(posedge clk) read_take && (sweep_seq_req.mode == ModeMlc));
  c_mode_tlc :
  cover property (@(posedge clk) read_take && (sweep_seq_req.mode == ModeTlc));
  c_mode_qlc :
  cover property (@(posedge clk) read_take && (sweep_seq_req.mode == ModeQlc));

  c_encoding_twos :
  cover property (@(posedge clk) read_take && sweep_seq_req.change_level &&
    (seq_sweep_level_entry.encoding == EncTwos));
  c_encoding_sign_magnitude :
  cover property (@(posedge clk) read_take && sweep_seq_req.change_level &&
    (seq_sweep_level_entry.encoding == EncSignMag));
  c_encoding_offset_binary :
  cover property (@(posedge clk) read_take && sweep_seq_req.change_level &&
    (seq_sweep_level_entry.encoding == EncOffsetBin));

  c_offset_min :
  cover property (@(posedge clk) read_take && (sweep_seq_req.level == -8'sd128));
  c_offset_max :
  cover property (@(posedge clk) read_take && (sweep_seq_req.level == 8'sd127));

  // ---------------------------------------------------------------------------
  // Levels, repeats and pages
  // ---------------------------------------------------------------------------
  c_levels_one :
  cover property (@(posedge clk) job_take && (queue_sweep_job.order != OrderBisecting) &&
    (queue_sweep_job.level_count == LevelCountBits'(1)));
  c_levels_256 :
  cover property (@(posedge clk) job_take && (queue_sweep_job.level_count == LevelCountBits'(256)));
  c_repeat_16 :
  cover property (@(posedge clk) job_take && (queue_sweep_job.repeat_count == RepeatBits'(16)));
  c_repeat_read :
  cover property (@(posedge clk) read_take && (sweep_seq_req.ctx.repeat_index != '0));
  c_level_kept :
  cover property (@(posedge clk) read_take && !sweep_seq_req.change_level);
  c_job_start_same_offset :
  cover property (@(posedge clk) read_take && read_seen_q && sweep_seq_req.change_level &&
    (sweep_seq_req.ctx.page_index == '0) && (sweep_seq_req.ctx.read_index == '0) &&
    (sweep_seq_req.level == read_level_q));
  c_row_wrap :
  cover property (@(posedge clk) read_take && sweep_seq_req.ctx.first_of_page &&
    (sweep_seq_req.ctx.page_index != '0) && (sweep_seq_req.row < read_row_q));

  // ---------------------------------------------------------------------------
  // Bisecting results
  // ---------------------------------------------------------------------------
  c_bisect_found :
  cover property (@(posedge clk) job_end && (desc_q.order == OrderBisecting) &&
    sweep_wr_job.bisect_found);
  c_bisect_not_found :
  cover property (@(posedge clk) job_end && (desc_q.order == OrderBisecting) &&
    !sweep_wr_job.bisect_found);

endmodule

bind ryg_sweep_ctrl ryg_cover_sweep_chk u_cover_chk (.*);
