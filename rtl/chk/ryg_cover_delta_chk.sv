// =============================================================================
// ryg_cover_delta_chk.sv
// Cover points of the page delta engine
// =============================================================================

module ryg_cover_delta_chk
  import ryg_pkg::*;
(
    // Cover points read only some fields of the structs they are given
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    input logic rst_n,

    input logic         phy_data_valid,
    input logic         phy_data_last,
    input logic         seq_dlt_dout_start,
    input read_ctx_t    seq_dlt_ctx,
    input logic         dlt_seq_burst_busy,
    input logic         dlt_wr_record_valid,
    input logic         wr_dlt_record_ready,
    input read_record_t dlt_wr_record,
    input logic         dlt_hist_update_valid,
    input logic         hist_dlt_update_ready,
    input hist_update_t dlt_hist_update,
    input logic         dlt_regs_stray_beat
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned CellsPerBeat = 64;

  logic burst_beat;
  logic record_take;
  logic update_take;

  assign burst_beat  = phy_data_valid && dlt_seq_burst_busy;
  assign record_take = dlt_wr_record_valid && wr_dlt_record_ready;
  assign update_take = dlt_hist_update_valid && hist_dlt_update_ready;

  // ---------------------------------------------------------------------------
  // Beats of the running burst
  // ---------------------------------------------------------------------------
  logic [BeatIndexBits-1:0] page_beats_q;
  logic [BeatIndexBits-1:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_beats_q <= '0;
      beats_q      <= '0;
    end else if (seq_dlt_dout_start) begin
      page_beats_q <= seq_dlt_ctx.page_beats;
      beats_q      <= '0;
    end else if (burst_beat) begin
      beats_q <= beats_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Page lengths, window and class maps
  // ---------------------------------------------------------------------------
  c_page_beats_max :
  cover property (@(posedge clk) seq_dlt_dout_start &&
    (seq_dlt_ctx.page_beats == BeatIndexBits'(PageBeatsMax)));
  c_page_beats_short :
  cover property (@(posedge clk) seq_dlt_dout_start &&
    (seq_dlt_ctx.page_beats <= BeatIndexBits'(WindowBeats)));
  c_window_page_start :
  cover property (@(posedge clk) seq_dlt_dout_start && seq_dlt_ctx.window &&
    (seq_dlt_ctx.window_start == '0));
  c_window_page_end :
  cover property (@(posedge clk) seq_dlt_dout_start && seq_dlt_ctx.window &&
    ((seq_dlt_ctx.window_start + BeatIndexBits'(WindowBeats)) == seq_dlt_ctx.page_beats));
  c_window_next_page :
  cover property (@(posedge clk) seq_dlt_dout_start && seq_dlt_ctx.window &&
    seq_dlt_ctx.first_of_page && (seq_dlt_ctx.page_index != '0));
  c_classify_next_page :
  cover property (@(posedge clk) seq_dlt_dout_start && seq_dlt_ctx.classify &&
    seq_dlt_ctx.first_of_page && (seq_dlt_ctx.page_index != '0));

  // ---------------------------------------------------------------------------
  // Per-read counts and histogram updates
  // ---------------------------------------------------------------------------
  c_flip_back :
  cover property (@(posedge clk) record_take && (dlt_wr_record.counts.flip_backs != '0));
  c_toggle :
  cover property (@(posedge clk) record_take && (dlt_wr_record.counts.toggles != '0));
  c_class_b :
  cover property (@(posedge clk) record_take && (dlt_wr_record.counts.binned_b != '0));
  c_class_other :
  cover property (@(posedge clk) record_take && (dlt_wr_record.counts.binned_other != '0));
  c_above_range :
  cover property (@(posedge clk) record_take && (dlt_wr_record.counts.above_a != '0));
  c_descending_last_split :
  cover property (@(posedge clk) record_take && dlt_wr_record.ctx.last_of_page &&
    (dlt_wr_record.ctx.order == OrderDescending) && (dlt_wr_record.counts.last_a != '0) &&
    (dlt_wr_record.counts.binned_a != '0));
  c_all_cells_one_bin :
  cover property (@(posedge clk) update_take && (dlt_hist_update.bin != BinAddrBits'(AboveBin)) &&
    (dlt_hist_update.add_a == CellCountBits'(page_beats_q * CellsPerBeat)));

  // ---------------------------------------------------------------------------
  // Beat stream
  // ---------------------------------------------------------------------------
  c_beat_gap :
  cover property (@(posedge clk) dlt_seq_burst_busy && !phy_data_valid && (beats_q != '0));
  c_stray_beat :
  cover property (@(posedge clk) dlt_regs_stray_beat);
  c_length_early :
  cover property (@(posedge clk) burst_beat && phy_data_last && ((beats_q + 1'b1) < page_beats_q));
  c_length_late :
  cover property (@(posedge clk) burst_beat && !phy_data_last && ((beats_q + 1'b1) == page_beats_q));
  c_reset_in_dout :
  cover property (@(posedge clk) $fell(rst_n) && $past(dlt_seq_burst_busy));

endmodule

bind ryg_delta_engine ryg_cover_delta_chk u_cover_chk (.*);
